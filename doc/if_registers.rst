Registers, Table Loader and Banks
=================================

Overview
--------

Software controls Dunbar-TQ through an APB4 register port and supplies its
tables as a table image in system memory. A LOAD command makes the table
loader fetch the image over an AXI4 read master into the table bank that is
not active, check it, and mark the bank ready with the image's set id. Jobs
select a set by id, and a slice start that names a ready set in the other bank
swaps the banks. The register block also holds the dead-zone offsets, the
interrupt logic and the event counters.

Every register is 32 bits wide. Reserved bits read as zero and ignore writes.

APB4 Port
---------

The port is an APB4 completer with a 12-bit address and 32-bit data.

* Out of reset ``PREADY`` is high, so every transfer completes in its access
  phase without wait states.
* ``PSLVERR`` is asserted in the access phase of a read or write to an address
  that holds no register (section Register Map). Such a write has no effect and such a
  read returns zero.
* ``PADDR`` bits 1:0 are ignored. ``PSTRB`` and ``PPROT`` are ignored, so a
  write always updates the whole register.
* A write to a read-only register has no effect and gives no error.
* ``PREADY`` is low while ``rst_ni`` is low and in the first cycle after
  reset, so a transfer started then is held in its access phase until the
  block can take it.

Register Map
------------

Summary
~~~~~~~

The registers are listed below by byte offset. Access types are RO (read
only), RW (read and write), W1C (write 1 to clear), WC (any write clears)
and W1S (write 1 to start, reads 0).

====== ================ ======= ==============================================
Offset Name             Access  Content
====== ================ ======= ==============================================
0x000  ID               RO      Block identifier
0x004  VERSION          RO      Register interface and image format versions
0x008  CTRL             RW      Counter clear
0x00C  STATUS           RO/W1C  Bank states, active bank, loader state
0x010  IRQ_STATUS       W1C     Pending interrupts masked by IRQ_ENABLE
0x014  IRQ_ENABLE       RW      Interrupt enables
0x018  IRQ_RAW          RO      Pending interrupts before the mask
0x020  LOAD_ADDR_LO     RW      Image address bits 31:0
0x024  LOAD_ADDR_HI     RW      Image address bits 39:32
0x028  LOAD_LENGTH      RW      Image length in bytes
0x02C  LOAD_CMD         RW/W1S  Set id and start of a LOAD
0x030  DZ_OFFSET        RW      Dead-zone offsets for intra and inter jobs
0x034  IMAGE_INFO       RO      Rate-row geometry for image builders
0x040  CNT_JOBS_DONE    RO/WC   Jobs completed
0x044  CNT_JOBS_ERROR   RO/WC   Jobs that took an error status
0x048  CNT_CANCEL_DONE  RO/WC   Cancels honoured
0x04C  CNT_CANCEL_DROP  RO/WC   Cancels dropped
0x050  CNT_TID_MISMATCH RO/WC   Coefficient blocks dropped on a TID mismatch
0x054  CNT_LEN_ERROR    RO/WC   Coefficient blocks with a length error
====== ================ ======= ==============================================

Fields
~~~~~~

The fields of every register are given in the next table. Bits not listed are
reserved.

================ ====== ================ ====== =========== ====================================================
Register         Bits   Field            Access Reset       Description
================ ====== ================ ====== =========== ====================================================
ID               31:0   ID               RO     0x44545100  ASCII "DTQ" in bits 31:8
VERSION          15:0   REGS_VERSION     RO     0x0001      Register interface version
VERSION          23:16  IMAGE_VERSION    RO     0x01        Table image format version accepted by the loader
CTRL             0      COUNTER_CLEAR    W1S    0           Writing 1 clears every event counter
STATUS           0      BANK0_READY      RO     0           Bank 0 holds a ready set
STATUS           1      BANK0_LOADING    RO     0           Bank 0 is the target of a LOAD in progress
STATUS           2      BANK0_JOINT      RO     0           Bank 0 holds a ready set with the CbCr table
STATUS           7:4    BANK0_SET_ID     RO     0           Set id of bank 0 (valid when ready or loading)
STATUS           8      BANK1_READY      RO     0           Bank 1 holds a ready set
STATUS           9      BANK1_LOADING    RO     0           Bank 1 is the target of a LOAD in progress
STATUS           10     BANK1_JOINT      RO     0           Bank 1 holds a ready set with the CbCr table
STATUS           15:12  BANK1_SET_ID     RO     0           Set id of bank 1 (valid when ready or loading)
STATUS           16     ACTIVE_BANK      RO     0           Bank used by jobs without slice start
STATUS           17     LOAD_BUSY        RO     0           A LOAD is in progress
STATUS           18     LOAD_WAITING     RO     0           The LOAD waits for jobs in flight on its target bank
STATUS           19     SWAP_SEEN        W1C    0           A slice start swapped the banks. A swap in the
                                                            cycle of a clearing write sets the bit.
STATUS           22:20  LOAD_RESULT      RO     0           Result of the last finished LOAD (section Load Results)
IRQ_STATUS       0      LOAD_DONE        W1C    0           A LOAD finished and its bank is ready
IRQ_STATUS       1      LOAD_ERROR       W1C    0           A LOAD finished with an error
IRQ_STATUS       2      LOAD_REFUSED     W1C    0           A LOAD was refused
IRQ_STATUS       3      BANK_SWAP        W1C    0           A slice start swapped the banks
IRQ_STATUS       4      JOB_ERROR        W1C    0           A job took an error status
IRQ_ENABLE       4:0    ENABLE           RW     0           One enable per IRQ_STATUS bit
IRQ_RAW          4:0    RAW              RO     0           Pending bits, whatever the enables
LOAD_ADDR_LO     31:0   ADDR_LO          RW     0           Image byte address bits 31:0, bits 3:0 must be zero
LOAD_ADDR_HI     7:0    ADDR_HI          RW     0           Image byte address bits 39:32
LOAD_LENGTH      19:0   LENGTH           RW     0           Image length in bytes, a multiple of 16
LOAD_CMD         3:0    SET_ID           RW     0           Set id of the image
LOAD_CMD         31     START            W1S    0           Writing 1 issues a LOAD
DZ_OFFSET        8:0    INTRA            RW     171         Dead-zone offset of intra jobs, in 1/512
DZ_OFFSET        24:16  INTER            RW     85          Dead-zone offset of inter jobs, in 1/512
IMAGE_INFO       15:0   RATE_ROW_BITS    RO     RateRowW    Bits per rate row
IMAGE_INFO       23:16  RATE_ROW_BEATS   RO     see Tables  16-byte beats per rate row
IMAGE_INFO       31:24  MAX_RATE_ROWS    RO     see Tables  Largest rate-row count of an image
CNT_*            31:0   COUNT            RO/WC  0           Event count, wraps at 2^32
================ ====== ================ ====== =========== ====================================================

A write to LOAD_CMD stores SET_ID whether or not START is set. With START set,
the LOAD is issued with SET_ID from the same write and the address and length
held in LOAD_ADDR_LO, LOAD_ADDR_HI and LOAD_LENGTH at that time.

A dead-zone offset written above 256 is stored as 256, and the register reads
back 256. An offset of 256 is rounding to nearest, and a larger one would
round a level up past the nearest reconstruction, which no encoder wants.

A write of any value to a counter clears it. An event in the same cycle as the
clearing write is lost. Every counter other than CNT_JOBS_ERROR counts one
per event pulse, with at most one event of each kind per cycle.

CNT_CANCEL_DONE and CNT_CANCEL_DROP count the job queue's ``cancel_done_o``
and ``cancel_drop_o`` pulses, and every cancel transfer gives exactly one of
the two. The abandon of a job after a length error of its block counts in
neither.

JOB_ERROR is set, and CNT_JOBS_ERROR counts one, when a job takes a status
other than OK or CANCELLED. For a descriptor error the job queue counts the
job on ``job_error_o`` in the cycle after admission. For LEN_ERROR it counts
the job in the cycle after the block report, 5 cycles after the cycle in
which the block ends (section Block Outcomes of the coefficient port), and
CNT_LEN_ERROR also counts the block. Both registers read as changed from the
cycle after ``job_error_o`` is nonzero, and CNT_JOBS_ERROR adds two when two
jobs are counted in one cycle.

Load Results
~~~~~~~~~~~~

LOAD_RESULT takes one of the codes below. It is updated when a LOAD finishes,
and a refused LOAD leaves it unchanged.

==== ============= ======================================================================
Code Name          Meaning
==== ============= ======================================================================
0    NONE          No LOAD has finished since reset
1    OK            The image was fetched and checked, and the bank is ready
2    BUS_ERROR     A read returned a response other than OKAY
3    MALFORMED     The image broke a rule of section Command and Image Rules
4    BAD_COMMAND   The address or length broke a rule of section Command and Image Rules, and nothing was read
==== ============= ======================================================================

When a bus error and a malformed image occur in one LOAD, BUS_ERROR is
reported.

Interrupts
----------

``irq_o`` is a level, high while any bit of IRQ_STATUS is set, that is, while
a pending bit has its enable set. An event sets its pending bit whatever the
enable, so enabling a bit that is already pending raises ``irq_o`` at once.
Writing 1 to an IRQ_STATUS bit clears the pending bit, including one whose
enable is clear. An event in the same cycle as a clearing write sets the bit.

The events are listed below.

============ ==========================================================================
Bit          Set by
============ ==========================================================================
LOAD_DONE    A LOAD finishing with result OK
LOAD_ERROR   A LOAD finishing with result BUS_ERROR, MALFORMED or BAD_COMMAND
LOAD_REFUSED A LOAD_CMD write with START while a LOAD is in progress
BANK_SWAP    A slice start that swaps the banks (also sets STATUS.SWAP_SEEN)
JOB_ERROR    A job taking a status other than OK or CANCELLED (section Fields)
============ ==========================================================================

Table Loader
------------

Banks
~~~~~

There are two table banks. Each holds the tables of one image and a state:
invalid, loading or ready, with the image's 4-bit set id and a joint bit.
After reset both banks are invalid and bank 0 is active. The joint bit
(``joint`` of ``dtq_bank_state_t``, STATUS.BANKn_JOINT) is set when a LOAD
of the bank succeeds with a CbCr table (CHROMA_BEATS 15) and cleared when one
succeeds without it (CHROMA_BEATS 10). It is cleared with the ready state
when a LOAD of the bank is accepted or fails, so it is never set on a bank
that is not ready. Joint jobs are allowed only on a bank with the bit set
(section Validation and Status Codes of the job port). The active bank is
changed only by
the job queue, at a slice start that names the ready set in the other bank.

LOAD Acceptance
~~~~~~~~~~~~~~~

A LOAD always targets the bank that is not active. It is refused only while
another LOAD is in progress (STATUS.LOAD_BUSY set), which includes the cycle
in which that LOAD finishes. A refused LOAD sets LOAD_REFUSED and changes
nothing else. The loader copies the address, length and set id at acceptance,
so writes to LOAD_ADDR_LO, LOAD_ADDR_HI and LOAD_LENGTH during a LOAD only
affect the next one.

An accepted LOAD sets LOAD_BUSY and puts the target bank in state loading with
the new set id from the cycle after the access phase of the LOAD_CMD write.
From then on a slice start can no longer bind to the set that the bank held,
even if it was ready. Jobs already bound to the bank keep using it.

The loader then waits while the job queue reports jobs in flight on the target
bank (``bank_busy_i``), with STATUS.LOAD_WAITING set. When the bank is idle it
fetches and checks the image. On success the bank becomes ready with the set
id, and LOAD_DONE is raised. On any error the bank becomes invalid and
LOAD_ERROR is raised. LOAD_BUSY clears in the same cycle.

A LOAD whose command breaks a rule of section Command and Image Rules finishes with BAD_COMMAND in
the cycle after acceptance, without a read, and leaves the bank invalid.

AXI4 Read Master
~~~~~~~~~~~~~~~~

The read master issues INCR bursts of 16-byte beats over the image, in
address order. Its fixed signal values are given below.

========== ============ ==================================================
Signal     Value        Meaning
========== ============ ==================================================
ARSIZE     3'b100       16 bytes per beat
ARBURST    2'b01        INCR
ARLEN      0 to 15      1 to 16 beats
ARID       0            One ID, so data returns in order
ARCACHE    4'b0010      Normal, non-cacheable, non-bufferable
ARPROT     3'b010       Unprivileged, non-secure, data
========== ============ ==================================================

A burst ends at the next 256-byte boundary or at the end of the image,
whichever comes first. The image starts on a 16-byte boundary, so every burst
after the first starts on a 256-byte boundary and no burst crosses a 4 KB
boundary. At most 4 bursts are outstanding, and ARVALID is low for at least one cycle
after each address handshake. ``RREADY`` is high for the whole fetch, so the
loader never stalls the read data channel, and low at any other time.

A beat with any RRESP other than OKAY is an error. The loader stops issuing
addresses (an address already presented is held until it is accepted),
discards the data of every outstanding burst, and finishes with BUS_ERROR
once the last outstanding burst has returned RLAST. A malformed image ends
the fetch in the same way.

Image Layout
~~~~~~~~~~~~

A table image is a sequence of 16-byte beats of little-endian 32-bit words.
Word k of a beat occupies bits 32k+31 to 32k of the beat and bytes 4k to
4k+3 of it. The sections follow one another in the order below, with lengths
in beats. C is the chroma section's length, CHROMA_BEATS of the header,
which is 10 for an image with the Cb and Cr tables and 15 for one that also
holds the CbCr table. Every section after the chroma tables starts five
beats later in an image with the CbCr table.

=============== ============================= ============= =====================================
Beats           Section                       Length        Content
=============== ============================= ============= =====================================
0-1             Header                        2             Section Header
2               Slice parameters              1             Section Slice Parameters
3-40            Lambda table                  38            76 entries of 8 bytes
41-(40+C)       Chroma QP tables              C             Cb in beats 41-45, Cr in 46-50, CbCr in 51-55 when C is 15
(41+C)-(152+C)  Scaling list weights          112           28 lists of 4 beats
(153+C)-(154+C) Scaling list DC values        2             One byte per list
(155+C)-(156+C) Scaling list smallest weights 2             One byte per list
157+C-          Rate rows                     N x RB        N rows of RB beats
=============== ============================= ============= =====================================

The image length is therefore 16 x (157 + C + N x RB) bytes, with N the
rate-row count of the header and RB the beats per rate row. VERSION is 1 for
both chroma lengths.

Header
~~~~~~

The two header beats hold the words below.

==== ====== ==================== ======================================================
Word Bits   Field                Required value
==== ====== ==================== ======================================================
0    31:0   MAGIC                0x54515444 (bytes "DTQT")
1    7:0    VERSION              1
1    11:8   SET_ID               SET_ID of the LOAD command
2    31:0   IMAGE_BYTES          LOAD_LENGTH of the command
3    15:0   RATE_ROWS            0 to MAX_RATE_ROWS
3    31:16  RATE_ROW_BEATS       RATE_ROW_BEATS of IMAGE_INFO
4    31:0   PARAMS_BEATS         1
5    31:0   LAMBDA_BEATS         38
6    31:0   CHROMA_BEATS         10 or 15
7    31:0   SCALING_BEATS        116
==== ====== ==================== ======================================================

Bits of word 1 above bit 11 are ignored.

Slice Parameters
~~~~~~~~~~~~~~~~

The slice parameter beat holds the fields below. Bits not listed are ignored.

==== ====== ================ ===========================================
Word Bits   Field            Range
==== ====== ================ ===========================================
0    3:0    BIT_DEPTH        8 to 10
1    4:0    CB_QP_OFFSET     signed, two's complement
2    4:0    CR_QP_OFFSET     signed, two's complement
3    6:0    TS_MIN_QP        unsigned
3    12:8   CBCR_QP_OFFSET   signed, two's complement
==== ====== ================ ===========================================

CBCR_QP_OFFSET is the joint Cb-Cr QP offset of the slice (the PPS offset plus
the slice offset). The bank stores it as ``cbcr_qp_offset`` of its slice
parameters whatever C is, and only joint jobs use it.

Tables
~~~~~~

Lambda entry i (qP' from 0 to 75) takes bytes 8i to 8i+7 of the section as
a 64-bit little-endian value, with inv_kappa in bits 31:0 and kappa in bits
63:32, both unsigned U8.24. Beat 3 + j therefore holds entries 2j and 2j+1.

Chroma QP table entries are one byte each. Entry i of the Cb table is byte i
of the section, entry i of the Cr table is byte 80 + i and, when C is 15,
entry i of the CbCr table is byte 160 + i, for i from 0 to 75. Bytes 76 to
79, 156 to 159 and 236 to 239 are ignored. An entry is a signed 7-bit value
in bits 6:0 of its byte, and bit 7 is ignored. Entry i is the chroma QP for
qPi + QpBdOffset = i. The loader writes beats 0 to 4 of the section into the
Cb table, 5 to 9 into the Cr table and 10 to 14 into the CbCr table of the
target bank (``tbl_wr_o`` with the chroma section and the beat index from
the start of the section).

Scaling list s (0 to 27) occupies beats 41 + C + 4s to 44 + C + 4s, one byte
per weight in row-major order of an 8x8 grid, so weight (x, y) is byte 8y + x
of the list. A 4x4 or 2x2 list uses the top-left of the grid, and the other
bytes are stored and read with the list but never used. The DC value of list
s is byte s of beats 153 + C and 154 + C (bytes 28 to 31 are ignored), and
its smallest weight is byte s of beats 155 + C and 156 + C. The smallest
weight is the smallest weight the list can
apply to any position of any block, DC included where the DC value is used.
The loader stores it as given and does not check it.

A rate row is RateRowW bits (IMAGE_INFO.RATE_ROW_BITS), padded with zeros to
RB = ceil(RateRowW / 128) beats. Bit k of row r is bit k mod 128 of beat
157 + C + r x RB + floor(k / 128). Row r is written to row r of the target bank
in every rate RAM. The contents of a row are defined with the rate model.
MAX_RATE_ROWS is 2^RateRowAddrW. With the package values RateRowW = 864 and
RateRowAddrW = 6, RB is 7 and MAX_RATE_ROWS is 64.

Command and Image Rules
~~~~~~~~~~~~~~~~~~~~~~~

A LOAD command is rejected with BAD_COMMAND when any of the following holds:

* the address is not a multiple of 16;
* the length is not a multiple of 16;
* the length is below 32 bytes or above 16 x (172 + MAX_RATE_ROWS x RB) bytes,
  the length of the largest image with the CbCr table.

An image is malformed, with result MALFORMED, when any of the following holds:

* a header word differs from its required value in section Header, so a
  CHROMA_BEATS other than 10 or 15 is malformed;
* IMAGE_BYTES differs from 16 x (157 + CHROMA_BEATS + RATE_ROWS x
  RATE_ROW_BEATS);
* BIT_DEPTH is outside 8 to 10.

The loader checks the header as its beats arrive and stops the fetch at the
first error. The tables themselves are not checked. The contents of a bank
whose LOAD failed are undefined, and the bank stays invalid until a later
LOAD of it succeeds.

Rate-Row Broadcast
~~~~~~~~~~~~~~~~~~

Rate rows go to every lane and every accountant on ``rate_wr_valid_o`` and
``rate_wr_o``, at most one row per cycle and without backpressure. A row is
sent in the cycle after its last beat is accepted, with the target bank in
the bank field. Rows of a failed LOAD may have been sent, which is harmless
because the bank is not ready.

LOAD and Slice-Start Contention
-------------------------------

The job queue reads the bank states and binds descriptors, and the loader
owns the bank states. When they meet on one bank the outcomes are as follows.

========================================================== ==========================================================================
Case                                                       Outcome
========================================================== ==========================================================================
Slice start in the same cycle as the LOAD_CMD access phase The descriptor sees the bank states from before the LOAD
LOAD accepted in the cycle of a swap                       The LOAD targets the bank that the swap makes inactive
Slice start naming the set being loaded                    Waits at the descriptor port until the LOAD succeeds, then swaps
Slice start naming the set the target bank held ready      Waits, because acceptance removed the set, until a bank holds it ready
Jobs in flight on the target bank at acceptance            They finish on the old contents, and the fetch starts after them
LOAD that fails                                            The bank is invalid, and slice starts naming its set keep waiting
LOAD of the set id held by the active bank                 Accepted. A slice start naming the id keeps the active bank
Slice start that swaps to a set without the CbCr table     Swaps as usual. Joint jobs in flight keep the old bank, and joint descriptors bound to the new one are field errors
Second LOAD while one is in progress                       Refused, with LOAD_REFUSED, and the first LOAD is not affected
========================================================== ==========================================================================

The job queue must assert ``bank_busy_i`` for a bank from the cycle after a
job binds to it until that job retires, so that the loader, which samples it
from the cycle after acceptance, never misses a job bound in the acceptance
cycle.

Ports
-----

dtq_regs
~~~~~~~~

The register block's ports besides ``clk_i`` and ``rst_ni`` are listed below.
Event inputs are single-cycle pulses, except ``job_error_i``, which is a count.

====================== ===== ============================== ============================================
Port                   Dir   Width                          Function
====================== ===== ============================== ============================================
psel_i .. pslverr_o    APB   as in the top level            APB4 completer
load_cmd_valid_o       out   1                              LOAD_CMD write with START
load_cmd_o             out   dtq_load_cmd_t                 Address, length and set id
load_busy_i            in    1                              STATUS.LOAD_BUSY
load_waiting_i         in    1                              STATUS.LOAD_WAITING
load_refused_i         in    1                              Pulse, a LOAD was refused
load_finish_i          in    1                              Pulse, a LOAD finished
load_result_i          in    dtq_load_result_e              Result with load_finish_i
bank_state_i           in    NumBanks x dtq_bank_state_t    Bank states
active_bank_i          in    1                              Active bank
swap_i                 in    1                              Pulse, the job queue swapped banks
dz_intra_o, dz_inter_o out   9 each                         Dead-zone offsets, at most 256
job_done_i             in    1                              Pulse, a job completed
job_error_i            in    JobErrorCountW                 Jobs that took an error status, 0 to 2
cancel_done_i          in    1                              Pulse, a cancel was honoured
cancel_drop_i          in    1                              Pulse, a cancel was dropped
tid_mismatch_i         in    1                              Pulse, a block was dropped on a TID mismatch
len_error_i            in    1                              Pulse, a block had a length error
irq_o                  out   1                              Interrupt level
====================== ===== ============================== ============================================

dtq_table_loader
~~~~~~~~~~~~~~~~

The loader's ports besides ``clk_i`` and ``rst_ni`` are listed below.

====================== ===== ============================== ============================================
Port                   Dir   Width                          Function
====================== ===== ============================== ============================================
load_cmd_valid_i       in    1                              LOAD request from the registers
load_cmd_i             in    dtq_load_cmd_t                 Address, length and set id
load_busy_o            out   1                              A LOAD is in progress
load_waiting_o         out   1                              Waiting for the target bank to drain
load_refused_o         out   1                              Pulse, a LOAD was refused
load_finish_o          out   1                              Pulse, a LOAD finished
load_result_o          out   dtq_load_result_e              Result with load_finish_o
m_axi_ar*, m_axi_r*    AXI   as in the top level            AXI4 read master (no AW, W or B channels)
bank_state_o           out   NumBanks x dtq_bank_state_t    Bank states
active_bank_i          in    1                              Active bank
swap_i                 in    1                              Pulse, the job queue swapped banks
bank_busy_i            in    NumBanks                       Jobs in flight per bank
tbl_wr_valid_o         out   1                              Table write to the store
tbl_wr_o               out   dtq_tbl_wr_t                   Bank, section, beat index and data
rate_wr_valid_o        out   1                              Rate-row broadcast
rate_wr_o              out   dtq_rate_wr_t                  Bank, row and data
====================== ===== ============================== ============================================

dtq_table_store
~~~~~~~~~~~~~~~

The store's read ports have a latency of one cycle and take one read per
cycle. The read data of a port holds its value while the port's enable is
low. The scaling lists sit in four RAMs, one per beat of a list, each with an
entry for every list of both banks, so one read returns a whole list with its
DC value. The store's ports besides
``clk_i`` and ``rst_ni`` are listed below.

====================== ===== ======================================== ==========================================
Port                   Dir   Width                                    Function
====================== ===== ======================================== ==========================================
tbl_wr_valid_i         in    1                                        Table write from the loader
tbl_wr_i               in    dtq_tbl_wr_t                             Bank, section, beat index and data
cqp_rd_en_i            in    1                                        Chroma QP read
cqp_rd_bank_i          in    1                                        Bank
cqp_rd_comp_i          in    1                                        0 Cb, 1 Cr
cqp_rd_idx_i           in    7                                        Entry, 0 to 75
cqp_rd_data_o          out   signed 7                                 Entry of the Cb or Cr table
cqp_rd_joint_data_o    out   signed 7                                 Entry of the CbCr table at the same index
lam_rd_en_i            in    1                                        Lambda read
lam_rd_bank_i          in    1                                        Bank
lam_rd_idx_i           in    7                                        Entry, 0 to 75
lam_rd_data_o          out   64                                       kappa in 63:32, inv_kappa in 31:0
sl_rd_en_i             in    1                                        Scaling list read, one list per cycle
sl_rd_bank_i           in    1                                        Bank
sl_rd_id_i             in    5                                        List, 0 to 27
sl_rd_list_o           out   dtq_scaling_list_t                       The 64 weights of the grid and the DC value
sl_min_o               out   NumBanks x NumScalingLists     x 8           Smallest weights
slice_params_o         out   NumBanks x dtq_slice_params_t            Slice parameters
====================== ===== ======================================== ==========================================

A chroma QP read returns both entries of its index in the same cycle, so
the QP unit gets the component's entry and the CbCr entry from one read. On
a bank without the CbCr table ``cqp_rd_joint_data_o`` is undefined, which is
harmless because a joint job bound to such a bank is a field error. A read
with an index outside its range returns an undefined value. A read of a bank
that is being loaded returns an undefined value.
