#!/usr/bin/env bash
# Append one-line RTL faults to mutants.tsv: draw.sh [control [data]], 15 of each by default
set -euo pipefail
cd "$(dirname "$0")/../.."

control=${1:-15}
data=${2:-$control}
table=dv/mutants/mutants.tsv

# Units and their files
unit_of() {
  case $1 in
    vt_ram_1r1w) echo ram ;;
    vt_apb_bridge | vt_regfile | vt_tblseq) echo "${1#vt_}" ;;
    *) echo "${1#vt_}" | sed 's/_.*//' ;;
  esac
}

unit_files() {
  local f
  for f in rtl/vt_{port,qos,rdret,txq,sched,tcheck,bank,refm,pwr,actgov,ecc,init,sync}*.sv \
    rtl/vt_{regfile,tblseq,apb_bridge,ram_1r1w}.sv; do
    case $f in *_pkg.sv | *_if.sv) continue ;; esac
    echo "$f"
  done | LC_ALL=C sort -u
}

# Own test group, else a group that builds the file, else the top level
test_of() {
  local unit=$1 base=$2 group
  for group in "dv/tests/$unit" "dv/tests/unit/vt_$unit"; do
    if compgen -G "$group/test_*.py" >/dev/null; then
      echo "$group"
      return
    fi
  done
  group=$(grep -rl --include='test_*.py' "$base\.sv" dv/tests | grep -v '^dv/tests/top/' | LC_ALL=C sort | head -n 1 || true)
  if [[ -n $group ]]; then
    dirname "$group"
  elif [[ $base == vt_sync_reset ]]; then
    echo 'dv/tests/top/test_top.py::test_top[large-top_reset]'
  else
    echo 'dv/tests/top/test_top.py::test_top[large-top_random]'
  fi
}

# Candidate lines with their class and fault
candidates() {
  local f base unit
  for f in $(unit_files); do
    base=$(basename "$f" .sv)
    unit=$(unit_of "$base")
    awk -v unit="$unit" -v file="$f" -v test="$(test_of "$unit" "$base")" \
      -f dv/mutants/lines.awk "$f"
  done
}

# Lines already in the table leave the pool, so a later draw only adds rows.
# The pool is in file and line order and the random source is fixed, so the
# same RTL always gives the same draw. A unit gives at most its share of a
# class until the other units run out.
pick() {
  local class=$1 n=$2 pool units
  pool=$(candidates | awk -F'\t' -v class="$class" '
    NR == FNR { if ($0 !~ /^#/ && $1 != "id") seen[$3 "\t" $7] = 1; next }
    $1 == class && !(($3 "\t" $6) in seen)' <(cat "$table" 2>/dev/null) -)
  [[ -n $pool ]] || return 0
  units=$(cut -f2 <<<"$pool" | sort -u | wc -l)
  shuf --random-source=<(yes vetiver-dmc) <<<"$pool" |
    awk -F'\t' -v n="$n" -v cap=$(((n + units - 1) / units)) '
      taken < n && used[$2] < cap { print; used[$2]++; taken++; next }
      { rest[++spare] = $0 }
      END { for (i = 1; taken < n && i <= spare; i++) { print rest[i]; taken++ } }'
}

if [[ ! -f $table ]]; then
  {
    echo "# Deliberate test bugs, applied by run.py only to copies of the RTL"
    printf 'id\tunit\tfile\tline\tclass\toperator\told\tnew\ttest\twaived\n'
  } >"$table"
fi

before=$(grep -c '^m[0-9]' "$table" || true)
last=$(awk -F'\t' '$1 ~ /^m[0-9]+$/ { n = substr($1, 2) + 0; if (n > max) max = n } END { print max + 0 }' "$table")

# Append, numbered in file and line order
{
  pick control "$control"
  pick data "$data"
} | LC_ALL=C sort -t$'\t' -k3,3 -k4,4n |
  awk -F'\t' -v OFS='\t' -v last="$last" '
    { printf "m%02d\t%s\t%s\t%s\t%s\t%s\t%s\t%s\t%s\t\n", last + NR, $2, $3, $4, $1, $5, $6, $7, $8 }' >>"$table"

added=$(($(grep -c '^m[0-9]' "$table") - before))
echo "added $added rows to $table"
awk -F'\t' 'NR > 2 { print $2, $5 }' "$table" | sort | uniq -c
((added == control + data)) || { echo "draw.sh: wanted $((control + data)) rows, pool gave $added" >&2; exit 1; }
