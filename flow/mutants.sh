#!/bin/bash
# One mutant of a block's table MUTANT_TABLE (tests/<block>/mutants.tsv):
# planted in a copy of rtl/ sva/ tests/, the row's bench built from the copy
# and its test run with the flags of make test. Writes one outcome line to
# <work>/<id>.result.
set -u
id=$1
work=$(mkdir -p "$2" && cd "$2" && pwd)
table=${MUTANT_TABLE:-tests/ps2_host/mutants.tsv}
field() { awk -F'\t' -v id="$id" -v n="$1" '!/^#/ && $1 == id { print $n }' "$table"; }
file=$(field 2) line=$(field 3) old=$(field 4) new=$(field 5)
dir=$(field 6) run=$(field 7) waiver=$(field 8)
copy=$work/$id
result=$work/$id.result
say() { echo "$1 $id $file:$line $dir $run${2:+ ($2)}" | tee "$result"; }

rm -rf "$copy" "$result"
mkdir -p "$copy"
if [ -z "$file" ] || [ ! -f "$file" ] || [ ! -f "$dir/runs.txt" ]; then
  say "bad-row"
  exit 0
fi
cp -r rtl sva tests "$copy"/

# Literal replacement on the one line; the old text must occur exactly once.
awk -v ln="$line" -v old="$old" -v new="$new" '
  NR == ln {
    rest = $0; out = ""; count = 0
    while ((at = index(rest, old)) > 0) {
      count++; out = out substr(rest, 1, at - 1) new; rest = substr(rest, at + length(old))
    }
    if (count != 1) { exit 3 }
    $0 = out rest
  }
  { print }' "$file" > "$copy/$file" || { say "bad-row" "old text not once on line $line"; exit 0; }
cmp -s "$file" "$copy/$file" && { say "bad-row" "no change"; exit 0; }

flags=$SIM_FLAGS
if [ -f "$dir/main.cpp" ]; then
  flags="${SIM_FLAGS/--binary/} --cc --exe --build --timing $(realpath "$copy/$dir/main.cpp")"
fi
args=$(awk -v r="$run" '$1 == r { $1 = ""; print }' "$dir/runs.txt")
[ -n "$args" ] || { say "bad-row" "no run $run in $dir/runs.txt"; exit 0; }

# Built and run inside the copy, so every path in files.f names the mutant.
cd "$copy" || exit 1
# shellcheck disable=SC2086
if ! verilator $flags -f "$dir/files.f" --Mdir obj -o sim > build.log 2>&1 || [ ! -x obj/sim ]; then
  say "build-error" "$(grep -m1 '%Error' build.log)"
  exit 0
fi
# shellcheck disable=SC2086
timeout "$MUTANT_TIMEOUT" obj/sim $SIM_PLUSARGS $args > run.log 2>&1
rc=$?
# Passed as make test counts a pass; killed only by a failing check in the log.
first_error=$(grep -m1 -E 'TEST FAILED|%Error|%Fatal' run.log | cut -c1-100)
if [ $rc -eq 0 ] && grep -q '^TEST PASSED' run.log && [ -z "$first_error" ]; then
  say "SURVIVED" "${waiver:+waived: $waiver}"
elif [ $rc -eq 124 ]; then
  say "timeout" "no result in $MUTANT_TIMEOUT s"
elif [ -n "$first_error" ]; then
  say "killed" "$first_error"
else
  say "no-error-line" "exit $rc and no failing check in the log"
fi
rm -rf obj
