#!/usr/bin/env bash
# Draws the mutant lines into mutants.tsv; rows already in the table are kept.
#
# Candidates are the statement lines of the files in units.txt that some operator in operators.txt
# can change. Each class (control, datapath) is shuffled with a fixed random source, and lines are
# taken in that order until the class has its share. A row whose mutant does not build, or whose
# line is gone from the RTL, moves to removed.tsv; a later draw adds replacement rows only.
set -euo pipefail
cd "$(dirname "$0")/../.."

share=${SHARE:-15}
work=${BUILD:-build}/mutants/draw
rm -rf "$work"
mkdir -p "$work"

# DRAW_FILES limits a later draw to the named RTL files, so a new unit's share comes from its own
# lines, and DRAW_LINES further to line numbers or ranges of them (for example "229-246 304"), so
# that rows can be drawn on a change to a unit that already has its share
python3 dv/mutants/mutants.py candidates >"$work/all_candidates.tsv"
if [ -n "${DRAW_FILES:-}" ]; then
  awk -F'\t' -v files=" ${DRAW_FILES} " 'index(files, " " $1 " ")' "$work/all_candidates.tsv" \
    >"$work/candidates.tsv"
else
  cp "$work/all_candidates.tsv" "$work/candidates.tsv"
fi
if [ -n "${DRAW_LINES:-}" ]; then
  awk -F'\t' -v lines="${DRAW_LINES}" '
    BEGIN { count = split(lines, ranges, " ") }
    {
      for (i = 1; i <= count; i++) {
        bounds = split(ranges[i], ends, "-")
        low = ends[1]; high = (bounds > 1) ? ends[2] : ends[1]
        if ($2 + 0 >= low + 0 && $2 + 0 <= high + 0) { print; next }
      }
    }' "$work/candidates.tsv" >"$work/candidates_lines.tsv"
  mv "$work/candidates_lines.tsv" "$work/candidates.tsv"
fi
for class in control datapath; do
  awk -F'\t' -v class="$class" '$4 == class' "$work/candidates.tsv" |
    shuf --random-source=<(yes) >"$work/order_$class.tsv"
done

python3 dv/mutants/mutants.py fill --work "$work" --per-class "$share"
echo "$(($(wc -l <dv/mutants/mutants.tsv) - 1)) rows in dv/mutants/mutants.tsv"
