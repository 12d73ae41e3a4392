#!/usr/bin/env python3
# =============================================================================
# gen_table_image.py : writes a default table image for the testbench
# =============================================================================

import argparse
import math
import sys

# Committed images, written with -o dv/tests/cases/<file> and these options:
#   table_image_b10.hex          --bit-depth 10
#   table_image_b8.hex           --bit-depth 8 --rate-variant 1
#   table_image_b10_lists.hex    --bit-depth 10 --set-id 2 --scaling-lists
#   table_image_b10_joint.hex    --bit-depth 10 --set-id 3 --joint --cbcr-offset -2
#   table_image_b10_joint_p6.hex --bit-depth 10 --set-id 4 --joint --cbcr-offset 6
#   table_image_b8_joint.hex     --bit-depth 8 --set-id 5 --joint --cbcr-offset 3 --rate-variant 1

MAGIC = 0x54515444
VERSION = 1
TABLE_BEATS = 167
CHROMA_BEATS = 10
JOINT_CHROMA_BEATS = 15
RATE_ROW_BITS = 864
RATE_ROW_BEATS = (RATE_ROW_BITS + 127) // 128
ROW_ENTRIES = RATE_ROW_BITS // 16
RATE_ROWS = 16

# HEVC-like chroma mapping of qPi 30..43, used as a plausible default
CHROMA_KNEE = [29, 30, 31, 32, 33, 33, 34, 34, 35, 35, 36, 36, 37, 37]


def chroma_qp(qpi, shift):
    if qpi < 30:
        value = qpi
    elif qpi <= 43:
        value = CHROMA_KNEE[qpi - 30]
    else:
        value = qpi - 6
    return value + shift


# CbCr mapping of the standard with pivots (30, 30) and (42, 36)
def joint_chroma_qp(qpi):
    if qpi <= 30:
        return qpi
    if qpi <= 42:
        return 30 + (6 + (qpi - 30) * 6) // 12
    return 36 + (qpi - 42)


def fixed_u8_24(value):
    return max(0, min(0xFFFFFFFF, int(round(value * (1 << 24)))))


# =============================================================================
# Rate rows
# =============================================================================

def bits_of(probability, variant):
    # U8.8 cost of a bin, clipped to 0.03..12 bits
    probability = min(max(probability, 2.0 ** -12), 0.98)
    bits = -math.log2(probability) * (1.0 + 0.04 * variant)
    return max(8, min(12 * 256, int(round(bits * 256))))


def flag_pair(probability_one, variant):
    return [bits_of(1.0 - probability_one, variant), bits_of(probability_one, variant)]


def sigmoid(value):
    return 1.0 / (1.0 + math.exp(-value))


# Coefficient row of one component and diagonal class. A zero costs less at
# high frequency and a significant flag costs less beside large neighbours or
# in the upper DQ states; larger levels cost less beside large neighbours.
def coefficient_row(chroma, diagonal, variant):
    entries = [0] * ROW_ENTRIES
    for state_set in range(3):
        for sig_class in range(4):
            bias = 0.4 - 0.7 * diagonal + 0.9 * sig_class + 0.35 * state_set - 0.4 * chroma
            pair = flag_pair(sigmoid(bias), variant)
            entries[8 * state_set + 2 * sig_class:8 * state_set + 2 * sig_class + 2] = pair
    for gtx_class in range(5):
        base = 24 + 6 * gtx_class
        gt1 = sigmoid(-0.9 + 0.6 * gtx_class - 0.25 * diagonal - 0.3 * chroma)
        parity = 0.5 - 0.03 * (gtx_class - 2)
        gt3 = sigmoid(-1.2 + 0.55 * gtx_class - 0.2 * diagonal - 0.3 * chroma)
        entries[base:base + 2] = flag_pair(gt1, variant)
        entries[base + 2:base + 4] = flag_pair(1.0 - parity, variant)
        entries[base + 4:base + 6] = flag_pair(gt3, variant)
    return entries


# Transform-skip row: neighbours steer the sig, gt1 and sign flags
def transform_skip_row(chroma, variant):
    entries = [0] * ROW_ENTRIES
    for neighbours in range(3):
        sig = sigmoid(-0.6 + 1.1 * neighbours - 0.4 * chroma)
        gt1 = sigmoid(-0.8 + 0.7 * neighbours - 0.3 * chroma)
        entries[2 * neighbours:2 * neighbours + 2] = flag_pair(sig, variant)
        entries[6 + 2 * neighbours:8 + 2 * neighbours] = flag_pair(gt1, variant)
        coded = sigmoid(-0.2 + 0.9 * neighbours - 0.3 * chroma)
        entries[22 + 2 * neighbours:24 + 2 * neighbours] = flag_pair(coded, variant)
    entries[12:14] = flag_pair(0.48, variant)
    entries[14:16] = flag_pair(sigmoid(-0.9 - 0.3 * chroma), variant)
    negative = [0.5, 0.3, 0.7]
    for sign_class in range(3):
        entries[16 + 2 * sign_class:18 + 2 * sign_class] = flag_pair(negative[sign_class], variant)
    return entries


# Last prefix row: entry 10(L - 2) + g holds the truncated-unary prefix of group g
def last_prefix_row(chroma, vertical, variant):
    entries = [0] * ROW_ENTRIES
    for log2_size in range(2, 7):
        largest = min(2 * log2_size - 1, 9)
        for group in range(largest + 1):
            bits = 0.0
            for bin_index in range(group):
                stop = 0.45 + 0.02 * bin_index + 0.05 * chroma + 0.03 * vertical
                bits += -math.log2(1.0 - stop)
            if group < largest:
                stop = 0.45 + 0.02 * group + 0.05 * chroma + 0.03 * vertical
                bits += -math.log2(stop)
            entries[10 * (log2_size - 2) + group] = max(
                8, min(0xFFFF, int(round(bits * 256 * (1.0 + 0.04 * variant)))))
    return entries


# Group flags: a CG beside a coded one is more likely coded
def group_flag_row(variant):
    entries = [0] * ROW_ENTRIES
    entries[0:2] = flag_pair(0.4, variant)
    entries[2:4] = flag_pair(0.8, variant)
    entries[4:6] = flag_pair(0.3, variant)
    entries[6:8] = flag_pair(0.7, variant)
    return entries


def rate_rows(variant):
    rows = []
    for chroma in range(2):
        for diagonal in range(4):
            rows.append(coefficient_row(chroma, diagonal, variant))
    rows.append(transform_skip_row(0, variant))
    rows.append(transform_skip_row(1, variant))
    rows.append(last_prefix_row(0, 0, variant))
    rows.append(last_prefix_row(0, 1, variant))
    rows.append(last_prefix_row(1, 0, variant))
    rows.append(last_prefix_row(1, 1, variant))
    rows.append(group_flag_row(variant))
    rows.append([0] * ROW_ENTRIES)
    assert len(rows) == RATE_ROWS
    return rows


# =============================================================================
# Scaling lists
# =============================================================================

# Lists 0 to 27 by matrix size (2x2, 4x4, 8x8) and kind. Kinds repeat intra
# Y, Cb, Cr, then inter Y, Cb, Cr inside each size group, so lists 0 and 1 are
# the two chroma lists of the smallest size and 26 and 27 the two luma lists
# of the largest.
def list_kind(list_id):
    if list_id < 2:
        return True, True
    if list_id >= 26:
        return list_id == 26, False
    matrix = (list_id - 2) % 6
    return matrix < 3, matrix % 3 != 0


# Weights grow with frequency from 16 at the top left, by up to 2.2 octaves for
# intra luma, less for inter and chroma, plus 0.025 octave per list id so that a
# wrong list id changes the result. The DC value of lists 14 to 27 sits just
# below the top-left weight.
def scaling_list(list_id):
    intra, chroma = list_kind(list_id)
    size = 2 if list_id < 2 else (4 if list_id < 8 else 8)
    octaves = (1.6 if intra else 1.1) * (0.75 if chroma else 1.0) + 0.025 * list_id
    grid = [255] * 64
    for y in range(size):
        for x in range(size):
            frequency = (x + y) / (2 * size - 2)
            weight = 16.0 * 2.0 ** (octaves * frequency ** 1.2) + 0.4 * (x - y)
            grid[8 * y + x] = max(1, min(255, int(round(weight))))
    used = [grid[8 * y + x] for y in range(size) for x in range(size)]
    dc = max(1, grid[0] - 2 - list_id % 3) if list_id >= 14 else 16
    smallest = min(used + [dc]) if list_id >= 14 else min(used)
    return grid, dc, smallest


def build(args):
    chroma_beats = JOINT_CHROMA_BEATS if args.joint else CHROMA_BEATS
    shift = chroma_beats - CHROMA_BEATS
    table_beats = TABLE_BEATS + shift
    beats = [[0, 0, 0, 0] for _ in range(table_beats + RATE_ROWS * RATE_ROW_BEATS)]
    image_bytes = 16 * len(beats)

    # Header
    beats[0] = [MAGIC, VERSION | (args.set_id << 8), image_bytes,
                RATE_ROWS | (RATE_ROW_BEATS << 16)]
    beats[1] = [1, 38, chroma_beats, 116]

    # Slice parameters, the CbCr offset in bits 12:8 of word 3
    beats[2] = [args.bit_depth, args.cb_offset & 0x1F, args.cr_offset & 0x1F,
                (args.ts_min_qp & 0x7F) | ((args.cbcr_offset & 0x1F) << 8)]

    # Lambda scale by qP', with a slight slope so a wrong index shows
    for entry in range(76):
        kappa = args.kappa * 2.0 ** ((entry - 37) / 120.0)
        word = 3 * 4 + 2 * entry
        beats[word // 4][word % 4] = fixed_u8_24(1.0 / kappa)
        beats[(word + 1) // 4][(word + 1) % 4] = fixed_u8_24(kappa)

    # Chroma QP tables, entry i for qPi + QpBdOffset = i
    offset = 6 * (args.bit_depth - 8)
    section = bytearray(16 * chroma_beats)
    for entry in range(76):
        section[entry] = chroma_qp(entry - offset, 0) & 0x7F
        section[80 + entry] = chroma_qp(entry - offset, args.cr_shift) & 0x7F
        if args.joint:
            section[160 + entry] = joint_chroma_qp(entry - offset) & 0x7F
    put_bytes(beats, 41, section)

    # Scaling lists, DC values and smallest weights. Grid bytes that a list
    # never reads hold 255, so that a read outside the list shows.
    if args.scaling_lists:
        lists = [scaling_list(list_id) for list_id in range(28)]
        put_bytes(beats, 51 + shift, bytes(weight for grid, _, _ in lists for weight in grid))
        put_bytes(beats, 163 + shift, bytes(dc for _, dc, _ in lists) + bytes(4))
        put_bytes(beats, 165 + shift, bytes(smallest for _, _, smallest in lists) + bytes(4))
    else:
        put_bytes(beats, 51 + shift, bytes([16]) * (28 * 64))
        put_bytes(beats, 163 + shift, bytes([16]) * 32)
        put_bytes(beats, 165 + shift, bytes([16]) * 32)

    # Rate rows in the layout of the rate model
    for row, entries in enumerate(rate_rows(args.rate_variant)):
        data = bytearray(16 * RATE_ROW_BEATS)
        for entry, cost in enumerate(entries):
            data[2 * entry] = cost & 0xFF
            data[2 * entry + 1] = cost >> 8
        put_bytes(beats, table_beats + row * RATE_ROW_BEATS, data)

    return [word for beat in beats for word in beat]


def put_bytes(beats, first_beat, data):
    for index, value in enumerate(data):
        beat = first_beat + index // 16
        word = (index % 16) // 4
        beats[beat][word] |= value << (8 * (index % 4))


def main():
    parser = argparse.ArgumentParser(description="Write a table image as hex words")
    parser.add_argument("-o", "--output", required=True)
    parser.add_argument("--set-id", type=int, default=1)
    parser.add_argument("--bit-depth", type=int, default=10)
    parser.add_argument("--cb-offset", type=int, default=0)
    parser.add_argument("--cr-offset", type=int, default=0)
    parser.add_argument("--cr-shift", type=int, default=1)
    parser.add_argument("--ts-min-qp", type=int, default=4)
    parser.add_argument("--kappa", type=float, default=0.57 * 2.0 ** (-8.0 / 3.0))
    parser.add_argument("--rate-variant", type=int, default=0)
    parser.add_argument("--scaling-lists", action="store_true",
                        help="non-flat scaling lists instead of flat ones")
    parser.add_argument("--joint", action="store_true",
                        help="add the CbCr chroma QP table")
    parser.add_argument("--cbcr-offset", type=int, default=0)
    args = parser.parse_args()
    if not 0 <= args.rate_variant <= 4:
        parser.error("rate variant out of range")
    if not -16 <= args.cbcr_offset <= 15:
        parser.error("CbCr offset out of the 5-bit range")
    if math.isnan(args.kappa) or args.kappa <= 0:
        parser.error("kappa must be positive")

    words = build(args)
    with open(args.output, "w", encoding="ascii") as out:
        out.write("// Generated by dv/gen_table_image.py, do not edit\n")
        out.write(f"// set {args.set_id}, bit depth {args.bit_depth}, {RATE_ROWS} rate rows, "
                  f"{len(words) * 4} bytes\n")
        # The command line is written only for list and joint images, so that
        # the flat images stay byte-identical to their committed copies.
        if args.scaling_lists or args.joint:
            out.write("// Command: python3 dv/gen_table_image.py " + " ".join(sys.argv[1:]) + "\n")
        for word in words:
            out.write(f"{word:08x}\n")


if __name__ == "__main__":
    main()
