#!/usr/bin/env bash
# Prove a planted fault equivalent to the original design: run.sh ID
# The row's copy is made as make mutants makes it, then the equivalence
# checker compares the original module (rtl/) with the faulty one (mutant/).
set -euo pipefail
cd "$(dirname "$0")/../../.."
id=$1
row=$(awk -F'\t' -v id="$id" '$1 == id' dv/mutants/table.tsv)
[ -n "$row" ] || { echo "no row $id"; exit 1; }
file=$(cut -f3 <<< "$row")
old=$(cut -f5 <<< "$row")
new=$(cut -f6 <<< "$row")
work=build/equiv/$id
rm -rf "$work" && mkdir -p "$work/rtl" "$work/mutant"
cp rtl/*.sv "$work/rtl/"
python3 - "$file" "$old" "$new" "$work/mutant/$(basename "$file")" <<'PY'
import sys
source, old, new, target = sys.argv[1:]
lines = open(source).read().split("\n")
hits = [i for i, line in enumerate(lines) if line.replace("\t", " ") == old]
if len(hits) != 1:
    sys.exit("line gone")
lines[hits[0]] = new
open(target, "w").write("\n".join(lines))
PY
cp dv/mutants/equiv/"$id".* "$work/"
cd "$work" && eqy -f "$id.eqy" > eqy.log 2>&1 || { tail -5 eqy.log; exit 1; }
grep -q "DONE (PASS" eqy.log || { echo "not proved"; exit 1; }
echo "$id proved equivalent"
