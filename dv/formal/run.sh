#!/usr/bin/env bash
# =============================================================================
# run.sh : SymbiYosys proofs with one verdict line each
# =============================================================================

set -u

root=$(cd "$(dirname "$0")/../.." && pwd)
cd "$root" || exit 1

out=${OUT:-build}/formal
jobs=${JOBS:-2}
limit=${FORMAL_TIMEOUT:-900}

# abc hangs when TERM is unset or dumb, or TMPDIR is long
export TMPDIR=/tmp
case "${TERM:-dumb}" in dumb) export TERM=xterm ;; esac

# -----------------------------------------------------------------------------
# Tools
# -----------------------------------------------------------------------------
missing=0
for tool in sby yosys yosys-abc yosys-smtbmc yices-smt2 bitwuzla; do
  if ! command -v "$tool" > /dev/null; then
    echo "formal: $tool not found"
    missing=1
  fi
done
[ "$missing" -eq 0 ] || exit 1

# -----------------------------------------------------------------------------
# Proof list, one entry per sby file and task
# -----------------------------------------------------------------------------
# Lines of one section of an sby file that apply to one task
section() {
  local file=$1 name=$2 task=$3
  awk -v name="[$name]" -v task="$task" '
    /^\[/ { on = ($1 == name); next }
    !on || NF == 0 || /^#/ { next }
    $1 ~ /:$/ { if ($1 != task ":") next; sub(/^[^:]*:[ \t]*/, "") }
    { print }' "$file"
}

proofs=()
for file in dv/formal/*.sby; do
  stem=$(basename "$file" .sby)
  tasks=$(section "$file" tasks "")
  if [ -z "$tasks" ]; then
    proofs+=("$stem -")
  else
    for task in $tasks; do proofs+=("$stem $task"); done
  fi
done
if [ "${#proofs[@]}" -eq 0 ]; then
  echo "formal: no sby files in dv/formal"
  exit 1
fi

# -----------------------------------------------------------------------------
# One proof
# -----------------------------------------------------------------------------
run_one() {
  local stem=$1 task=$2 name file dir start status rc secs engine mode depth bound
  file=dv/formal/$stem.sby
  name=$stem
  [ "$task" = - ] || name=${stem}_$task
  [ "$task" = - ] && task=""
  dir=$out/$name
  rm -rf "$dir" "$out/$name.verdict"

  start=$SECONDS
  timeout "$limit" sby -f -d "$dir" "$file" $task > "$out/$name.log" 2>&1
  rc=$?
  secs=$((SECONDS - start))
  status=$(awk '{ print $1; exit }' "$dir/status" 2> /dev/null)
  [ "$rc" -eq 124 ] && status="TIMEOUT after $limit s"
  [ -n "$status" ] || status="ERROR, see $out/$name.log"

  engine=$(section "$file" engines "$task" | head -n 1)
  mode=$(section "$file" options "$task" | awk '$1 == "mode" { print $2 }')
  depth=$(section "$file" options "$task" | awk '$1 == "depth" { print $2 }')
  case "$mode:$engine" in
    prove:abc*) bound="unbounded" ;;
    prove:*) bound="unbounded, induction depth ${depth:-20}" ;;
    *) bound="bounded, depth ${depth:-20}" ;;
  esac
  echo "formal $name: $status, $engine, $bound, $secs s" > "$out/$name.verdict"
}

export -f run_one section
export out limit

mkdir -p "$out"
printf '%s\n' "${proofs[@]}" | xargs -P "$jobs" -L 1 bash -c 'run_one "$0" "$1"'

# -----------------------------------------------------------------------------
# Verdicts
# -----------------------------------------------------------------------------
# A proof listed in known_failures.txt (name and reason) that ends in FAIL is
# reported with its reason and does not fail the run. Any other verdict of a
# listed proof fails it, a pass included, so that its entry is removed.
known=dv/formal/known_failures.txt
passed=0
failed=0
listed=0
for entry in "${proofs[@]}"; do
  read -r stem task <<< "$entry"
  name=$stem
  [ "$task" = - ] || name=${stem}_$task
  reason=$(awk -v name="$name" '$1 == name { $1 = ""; sub(/^ /, ""); print }' "$known" 2> /dev/null)
  if [ -s "$out/$name.verdict" ]; then
    verdict=$(cat "$out/$name.verdict")
  else
    verdict="formal $name: ERROR, no verdict"
  fi
  if [ -n "$reason" ] && [[ "$verdict" == "formal $name: FAIL,"* ]]; then
    echo "$verdict (known failure: $reason)"
    listed=$((listed + 1))
  elif [ -n "$reason" ]; then
    echo "$verdict (listed as a known failure: $reason)"
    failed=$((failed + 1))
  elif [[ "$verdict" == "formal $name: PASS,"* ]]; then
    echo "$verdict"
    passed=$((passed + 1))
  else
    echo "$verdict"
    failed=$((failed + 1))
  fi
done
echo "formal: $passed passed, $failed failed, $listed known failures"
[ "$failed" -eq 0 ]
