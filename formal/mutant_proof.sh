#!/usr/bin/env bash
# =============================================================================
# mutant_proof.sh : equivalence proof of one surviving mutant
# =============================================================================
# Usage: formal/mutant_proof.sh ID [OUT]
# The row ID of dv/mutants/mutants.tsv is applied to a copy of its file under
# OUT/ID/src, with the module renamed <module>_mutant, and the proof
# formal/mutant_<id>.sby runs on it in OUT/ID/proof. The line is found by its
# old text nearest the recorded number, as the mutation run finds it.
set -u

id=${1:?usage: mutant_proof.sh ID [OUT]}
out=${2:-build/mutant_proofs}
table=dv/mutants/mutants.tsv
sby_file=formal/mutant_$(echo "$id" | tr 'A-Z' 'a-z').sby

[ -f "$sby_file" ] || { echo "mutant_proof.sh: no proof $sby_file"; exit 2; }
row=$(awk -F'\t' -v id="$id" '$1 == id { print; exit }' "$table")
[ -n "$row" ] || { echo "mutant_proof.sh: no row $id in $table"; exit 2; }
IFS=$'\t' read -r _ file number old new _ <<<"$row"

# =============================================================================
# Mutant copy
# =============================================================================
src="$out/$id/src"
rm -rf "$out/$id"
mkdir -p "$src"
module=$(basename "$file" .sv)
copy="$src/${module}_mutant.sv"

found=$(OLD="$old" awk -v want="$number" '
  { text = $0; sub(/^[ \t]+/, "", text); sub(/[ \t]+$/, "", text) }
  text == ENVIRON["OLD"] {
    d = NR - want; if (d < 0) d = -d
    if (best == "" || d < nearest) { best = NR; nearest = d }
  }
  END { print (best == "" ? 0 : best) }' "$file")
if [ "$found" -eq 0 ]; then
  echo "mutant_proof.sh: $id: line gone from $file"
  exit 1
fi

OLD="$old" NEW="$new" awk -v at="$found" '
  NR == at {
    i = index($0, ENVIRON["OLD"])
    $0 = substr($0, 1, i - 1) ENVIRON["NEW"] substr($0, i + length(ENVIRON["OLD"]))
  }
  { print }' "$file" >"$copy.tmp"
diff "$file" "$copy.tmp" >"$out/$id/mutant.diff"
sed "s/^module $module\b/module ${module}_mutant/" "$copy.tmp" >"$copy"
rm -f "$copy.tmp"
changed=$(grep -c '^[<>]' "$out/$id/mutant.diff")
renamed=$(grep -c "^module ${module}_mutant\b" "$copy")
if [ "$changed" -ne 2 ] || [ "$renamed" -ne 1 ]; then
  echo "mutant_proof.sh: $id: $changed lines changed and $renamed modules renamed in the copy"
  exit 1
fi
echo "$id: $file:$found applied to $copy"
cat "$out/$id/mutant.diff"

# =============================================================================
# Proof
# =============================================================================
start=$(date +%s)
MUTANT_DIR=$(cd "$src" && pwd) sby -f --prefix "$out/$id/proof" "$sby_file" >"$out/$id/sby.log" 2>&1
status=$?
seconds=$(($(date +%s) - start))
grep 'DONE (' "$out/$id/sby.log"
if [ $status -eq 0 ] && grep -q 'DONE (PASS' "$out/$id/sby.log" &&
  ! grep 'DONE (' "$out/$id/sby.log" | grep -qv 'DONE (PASS'; then
  echo "PASS $id: proved equivalent in ${seconds} s"
  exit 0
fi
echo "FAIL $id: proof did not pass in ${seconds} s, see $out/$id/sby.log"
exit 1
