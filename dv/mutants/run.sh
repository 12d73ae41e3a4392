#!/usr/bin/env bash
# =============================================================================
# run.sh : apply each mutant to a copy and run its test
# =============================================================================
# Usage: dv/mutants/run.sh [ID ...]   (all rows when no id is given)
# A mutant is killed when its test fails (exit status, closing line or the
# cycle watchdog). A build error or the wall-clock limit is reported as such
# and is no kill, and so is a row whose line is gone or that apply.py cannot
# put in.
set -uo pipefail
cd "$(dirname "$0")/../.."

table=dv/mutants/mutants.tsv
work=${BUILD:-build}/mutants
jobs=${JOBS:-$(nproc)}
mkdir -p "$work"

run_one() {
  local id=$1 file line class old new test copy
  IFS=$'\t' read -r _ file line class old new test < <(awk -F'\t' -v id="$id" '$1 == id' "$table")
  copy=$work/$id
  rm -rf "$copy"
  mkdir -p "$copy"
  cp -r rtl dv "$copy"/

  # Replace the occurrence of the old text nearest the recorded line
  python3 dv/mutants/apply.py "$copy/$file" "$line" "$old" "$new"
  case $? in
    0) ;;
    1)
      echo -e "$id\tgone\t$test"
      return
      ;;
    *)
      echo -e "$id\tapply-error\t$test"
      return
      ;;
  esac

  if ! make -C "$copy" -f dv/unit/unit.mk BUILD=build/unit JOBS=2 \
       "build/unit/$test/V$test" > "$copy/build.log" 2>&1; then
    echo -e "$id\tbuild-error\t$test"
    return
  fi
  make -C "$copy" -f dv/unit/unit.mk BUILD=build/unit "build/unit/$test.result" > /dev/null 2>&1
  # Exit 124 is the wall-clock limit of unit.mk, which is no kill
  if grep -q '^PASS' "$copy/build/unit/$test.result" 2> /dev/null; then
    echo -e "$id\tsurvived\t$test"
  elif grep -q '^FAIL .* exit 124 ' "$copy/build/unit/$test.result" 2> /dev/null; then
    echo -e "$id\ttimeout\t$test"
  elif [ -f "$copy/build/unit/$test.result" ]; then
    echo -e "$id\tkilled\t$test"
  else
    echo -e "$id\tno-result\t$test"
  fi
}
if [ "${1:-}" = "--one" ]; then
  run_one "$2"
  exit 0
fi

if [ "$#" -gt 0 ]; then
  ids=("$@")
else
  mapfile -t ids < <(awk -F'\t' '$1 ~ /^m[0-9]+$/ {print $1}' "$table")
fi

printf '%s\n' "${ids[@]}" | xargs -P "$jobs" -I{} "$0" --one {} | sort > "$work/results.tsv"
cat "$work/results.tsv"
killed=$(grep -c $'\tkilled\t' "$work/results.tsv")
total=$(wc -l < "$work/results.tsv")
echo "mutants: $killed killed of $total"
