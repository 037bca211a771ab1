#!/usr/bin/env bash
# usage: prove.sh ID HARNESS "FILES" NOMATCH... ; run from the repository root
# A harness of - proves the module TOP alone (eq_harness otherwise). EQY_JOBS sets the eqy jobs,
# EQY_TIMEOUT its limit in seconds, and BLACKBOX names modules that both sides keep as black
# boxes. IDS, for example IDS=m030, keeps only the rows it names.
set -euo pipefail
id=$1; harness=$2; files=$3; shift 3
if [ -n "${IDS:-}" ] && [[ ",$IDS," != *",$id,"* ]]; then
  echo "$id: not among IDS, not run"
  exit 0
fi
top=${TOP:-eq_harness}
root=$(pwd)
dir=$(realpath -m ${EQY_BUILD:-build/eqy})/$id
rm -rf $dir; mkdir -p $dir/gate
row=$(awk -F'\t' -v id="$id" '!/^#/ && $1 == id' dv/mutants.tsv)
IFS=$'\t' read -r _ unit file line kind old new test <<<"$row"
export MUTANT_LINE=$line MUTANT_OLD=$old MUTANT_NEW=$new
# The row's line, or else the one line that holds the old text, as the mutant runner takes it
awk '
  function stripped(text) { sub(/^[ \t]+/, "", text); sub(/[ \t]+$/, "", text); return text }
  NR == FNR { if (stripped($0) == ENVIRON["MUTANT_OLD"]) { hits++; last = FNR; if (FNR == ENVIRON["MUTANT_LINE"]) exact = 1 } next }
  FNR == 1 { target = exact ? ENVIRON["MUTANT_LINE"] : (hits == 1 ? last : 0); if (!target) { print "line mismatch" > "/dev/stderr"; exit 3 } }
  FNR == target { match($0, /^[ \t]*/); $0 = substr($0, 1, RLENGTH) ENVIRON["MUTANT_NEW"] }
  { print }
' $file $file > $dir/gate/$(basename $file)
diff $file $dir/gate/$(basename $file) || true
if [ -f dv/mutants/eqy/$id.gate.py ]; then python3 dv/mutants/eqy/$id.gate.py $dir/gate/$(basename $file); diff $file $dir/gate/$(basename $file) || true; fi
gold_files=""; gate_files=""
for f in $files; do
  gold_files="$gold_files $root/$f"
  if [ "$f" = "$file" ]; then gate_files="$gate_files $dir/gate/$(basename $f)"; else gate_files="$gate_files $root/$f"; fi
done
if [ "$harness" != "-" ]; then
  gold_files="$gold_files $root/dv/mutants/eqy/$harness"
  gate_files="$gate_files $root/dv/mutants/eqy/$harness"
fi
read_opts="-D SYNTHESIS -D RDG_SIZE_CHIPTEST -I $root/rtl/common --top $top"
for m in ${BLACKBOX:-}; do read_opts="$read_opts --blackboxed-module $m"; done
{
  echo "[gold]"
  echo "read_slang $read_opts $gold_files"
  echo "prep -top $top"
  echo "flatten"
  echo "opt_clean"
  echo
  echo "[gate]"
  echo "read_slang $read_opts $gate_files"
  echo "prep -top $top"
  echo "flatten"
  echo "opt_clean"
  echo
  echo "[match *]"
  if [ -n "${MATCH:-}" ]; then echo "nodefault"; fi
  for n in "$@"; do echo "gold-nomatch $n"; done
  if [ -n "${MATCH:-}" ]; then echo "gold-match $MATCH"; fi
  echo
  # SAT first, because it settles the thousands of small partitions in one Yosys call each.
  # PDR then takes only those that induction to depth 5 leaves open. SAT=off skips it where
  # the partitions are mostly registers, which induction rarely closes.
  if [ "${SAT:-on}" != off ]; then
    echo "[strategy sat]"
    echo "use sat"
    echo "depth 5"
    echo
  fi
  echo "[strategy pdr]"
  echo "use sby"
  echo "engine abc pdr"
  echo "depth 20"
} > $dir/$id.eqy
cd $dir && timeout ${EQY_TIMEOUT:-1200} eqy -f -j ${EQY_JOBS:-8} $id.eqy
