#!/usr/bin/env bash
# =============================================================================
# run.sh : apply each mutant to a copy and run its test
# =============================================================================

set -euo pipefail

here=$(cd "$(dirname "$0")" && pwd)
root=$(cd "$here/../.." && pwd)
table=${MUTANTS_TABLE:-$here/mutants.tsv}
waivers=${MUTANTS_WAIVERS:-$here/waivers.txt}
proofs=${MUTANTS_PROOFS:-$here/proofs.txt}
invariants=${MUTANTS_INVARIANTS:-$here/invariants.txt}
out=$(realpath -m "${OUT:-build}/mutants")
jobs=${JOBS:-$(nproc)}
timeout=${MUTANT_TIMEOUT:-600}
proof_timeout=${MUTANT_PROOF_TIMEOUT:-300}
given=${MUTANT_BASELINE:+$(realpath -m "$MUTANT_BASELINE")}
[[ -f $given ]] || given=

# abc and yices hang when TERM is unset or dumb, or TMPDIR is long
export TMPDIR=/tmp
case "${TERM:-dumb}" in dumb) export TERM=xterm ;; esac

# Each case builds and runs with two jobs, so half as many cases run at once.
case_jobs=$((jobs < 2 ? 1 : 2))
parallel=$((jobs / case_jobs))

# -----------------------------------------------------------------------------
# One case: copy, apply, build and run
# -----------------------------------------------------------------------------
# The status file holds PASS, FAIL, TIMEOUT, NOBUILD or GONE.
run_case() {
  local name=$1 file=$2 line=$3 old=$4 new=$5 test=$6
  local dir=$out/$name verdict matches

  rm -rf "$dir"
  mkdir -p "$dir"
  cp -r "$root/rtl" "$root/dv" "$root/sw" "$dir/"

  # A line that moved is found again by its exact text.
  if [[ $(sed -n "${line}p" "$dir/$file" 2> /dev/null) != "$old" ]]; then
    matches=$(grep -nxF -- "$old" "$dir/$file" 2> /dev/null | cut -d: -f1 || true)
    if [[ -z $matches || $(wc -l <<< "$matches") -ne 1 ]]; then
      echo GONE > "$dir/status"
      return
    fi
    line=$matches
  fi
  NEW=$new awk -v target="$line" 'NR == target { print ENVIRON["NEW"]; next } { print }' \
    "$dir/$file" > "$dir/mutated.v"
  mv "$dir/mutated.v" "$dir/$file"

  # Several tests of one build may be named, separated by semicolons
  tr ';' '\n' <<< "$test" > "$dir/list.txt"
  python3 "$root/dv/run_tests.py" --root "$dir" --out "$dir/test" \
    --list "$dir/list.txt" --known /dev/null --jobs "$case_jobs" \
    --build-jobs "$case_jobs" --stop-on-fail "${reuse[@]}" \
    --timeout "$timeout" > "$dir/run.log" 2>&1 || true

  # Killed when any named test fails; a build failure or time-out is no kill.
  # The runs left over after a failure are stopped, and their lines are ignored.
  verdict=$(awk '$1 ~ /^(PASS|FAIL|TIMEOUT|NOBUILD)$/ { seen[$1] = 1 }
    END {
      if (seen["NOBUILD"]) print "NOBUILD"
      else if (seen["FAIL"]) print "FAIL"
      else if (seen["TIMEOUT"]) print "TIMEOUT"
      else if (seen["PASS"]) print "PASS"
    }' "$dir/run.log")
  echo "${verdict:-NOBUILD}" > "$dir/status"
}

# -----------------------------------------------------------------------------
# Equivalence proof of a surviving mutant
# -----------------------------------------------------------------------------
# The proof file ends as PROVED, or UNPROVED with the reason.
prove_case() {
  local name=$1
  local dir=$out/$name

  rm -f "$dir/proof"
  if [[ -n ${invariant_of[$name]+set} ]]; then
    prove_sequential "$@" > "$dir/proof.log" 2>&1 || true
  else
    prove_combinational "$@" > "$dir/proof.log" 2>&1 || true
  fi
  [[ -s $dir/proof ]] || echo "UNPROVED, no verdict" > "$dir/proof"
}

# eqy compares the mutated file with the original register by register, so it
# only suits a mutant that leaves the next state of every register unchanged.
prove_combinational() {
  local name=$1 file=$2 module others
  local dir=$out/$name
  module=$(basename "$file" .v)

  # The modules the mutated one instantiates are read unchanged on both sides
  others=$(find "$root/rtl" -maxdepth 1 -name 'bvr_*.v' ! -name "$module.v" | sort | tr '\n' ' ')
  {
    echo "[gold]"
    echo "read_verilog -sv -I$root/rtl/include $root/$file $others"
    echo "prep -top $module"
    echo
    echo "[gate]"
    echo "read_verilog -sv -I$root/rtl/include $dir/$file $others"
    echo "prep -top $module"
    echo
    echo "[strategy sat]"
    echo "use sat"
    echo "depth 1"
  } > "$dir/equiv.eqy"
  if (cd "$dir" && timeout "$proof_timeout" eqy -f equiv.eqy > eqy.log 2>&1) &&
    grep -q "Successfully proved designs equivalent" "$dir/eqy.log"; then
    echo PROVED > "$dir/proof"
  else
    echo "UNPROVED, eqy found no equivalence" > "$dir/proof"
  fi
}

# Both copies are flattened, and the mutated copy is cut at its registers: it
# reads the registers of the original copy, all but the free ones, and its next
# state is held for a cycle and compared with the original's. The harness
# asserts the reset in the first cycle and checks equal outputs, equal next
# state and the row's invariant, which k-induction then proves for every cycle.
# Registers without a reset therefore start alike in both copies.
prove_sequential() {
  local name=$1 file=$2
  local dir=$out/$name
  local top free depth settings invariant setting tool
  IFS=$'\t' read -r top free depth settings invariant <<< "${invariant_of[$name]}"
  [[ $top == - ]] && top=$(basename "$file" .v)
  [[ $free == - ]] && free=
  [[ $settings == - ]] && settings=default
  [[ $invariant == - ]] && invariant=

  for tool in yosys sby yosys-smtbmc yices-smt2 python3; do
    if ! command -v "$tool" > /dev/null; then
      echo "UNPROVED, $tool not found" > "$dir/proof"
      return
    fi
  done

  # Every parameter setting must be proved
  rm -rf "$dir/seq"
  for setting in $settings; do
    prove_setting "$name" "$top" "$free" "$depth" "$setting" "$invariant"
    [[ $(cat "$dir/proof" 2> /dev/null) == PROVED ]] || return
  done
}

prove_setting() {
  local name=$1 top=$2 free=$3 depth=$4 setting=$5 invariant=$6
  local dir=$out/$name work=$out/$name/seq/$5
  local copy source chparam=

  if [[ $setting != default ]]; then
    chparam="-chparam ${setting%%=*} ${setting#*=}"
  fi
  mkdir -p "$work"
  for copy in gold gate; do
    source=$root/rtl
    [[ $copy == gate ]] && source=$dir/rtl

    # Out-of-range part selects read as zero in both copies
    if ! yosys -q -l "$work/$copy.log" -p "
      read_verilog -sv -I$source/include $(find "$source" -maxdepth 1 -name 'bvr_*.v' | sort | tr '\n' ' ')
      hierarchy -top $top $chparam
      proc
      flatten
      opt_clean
      techmap t:\$shiftx
      opt_clean
      setundef -zero
      rename $top mutant_$copy
      write_json $work/$copy.json" > /dev/null; then
      echo "UNPROVED, yosys failed on the $copy copy with $setting parameters" > "$dir/proof"
      return
    fi
  done

  if ! python3 "$here/miter.py" --gold "$work/gold.json" --gate "$work/gate.json" \
    --gate-out "$work/gate_cut.json" --free "$free" --invariant "$invariant" \
    --harness "$work/harness.sv"; then
    echo "UNPROVED, no harness with $setting parameters" > "$dir/proof"
    return
  fi

  {
    echo "[options]"
    echo "mode prove"
    echo "depth $depth"
    echo
    echo "[engines]"
    echo "smtbmc yices"
    echo
    echo "[script]"
    echo "read_json gold.json"
    echo "read_json gate_cut.json"
    echo "read_verilog -formal harness.sv"
    echo "prep -top mutant_proof"
    echo "flatten"
    echo "opt_merge"
    echo "opt_clean"
    echo
    echo "[files]"
    echo "$work/gold.json"
    echo "$work/gate_cut.json"
    echo "$work/harness.sv"
  } > "$work/proof.sby"

  if (cd "$work" && timeout "$proof_timeout" sby -f proof.sby > sby.log 2>&1) &&
    grep -q "successful proof by k-induction" "$work/sby.log" &&
    grep -q "^PASS" "$work/proof/status" 2> /dev/null; then
    echo PROVED > "$dir/proof"
  elif grep -q "DONE (FAIL" "$work/sby.log"; then
    echo "UNPROVED, an assertion fails within $depth cycles of reset in $work/proof" > "$dir/proof"
  elif grep -q "returned FAIL for induction" "$work/sby.log"; then
    echo "UNPROVED, the assertions are not $depth-inductive in $work/proof" > "$dir/proof"
  else
    echo "UNPROVED, no verdict within $proof_timeout s in $work/sby.log" > "$dir/proof"
  fi
}

# -----------------------------------------------------------------------------
# Table
# -----------------------------------------------------------------------------
ids=()
declare -A file_of line_of operator_of old_of new_of test_of
while IFS=$'\t' read -r id file line class operator old new test; do
  [[ $id =~ ^M[0-9]+$ ]] || continue
  ids+=("$id")
  file_of[$id]=$file
  line_of[$id]=$line
  operator_of[$id]=$operator
  old_of[$id]=$old
  new_of[$id]=$new
  test_of[$id]=$test
done < "$table"

if [[ ${#ids[@]} -eq 0 ]]; then
  echo "mutants: no rows drawn in $table, nothing was checked"
  exit 1
fi

declare -A reason_of=()
while read -r id reason; do
  [[ -z $id || $id == \#* ]] && continue
  reason_of[$id]=${reason:-}
done < "$waivers"

declare -A proof_of=()
while read -r id reason; do
  [[ -z $id || $id == \#* ]] && continue
  proof_of[$id]=${reason:-}
done < "$proofs"

declare -A invariant_of=()
while IFS=$'\t' read -r id top free depth settings invariant; do
  [[ -z $id || $id == \#* ]] && continue
  invariant_of[$id]=$top$'\t'$free$'\t'$depth$'\t'$settings$'\t'$invariant
done < "$invariants"

# -----------------------------------------------------------------------------
# Run the unmutated tests and every row
# -----------------------------------------------------------------------------
# A test that fails without a mutant would make every mutant look killed, so
# every named test first passes on the unmutated sources. A pass recorded in
# the results of make test in the same CI run is taken as it stands.
mkdir -p "$out/baseline"
for id in "${ids[@]}"; do
  tr ';' '\n' <<< "${test_of[$id]}"
done | awk 'NF { $1 = $1; print }' | sort -u > "$out/baseline/named.txt"
: > "$out/baseline/list.txt"
: > "$out/baseline/results.txt"
while read -r test; do
  if [[ -z $given ]] || ! grep -qxF "PASS $test" "$given"; then
    echo "$test" >> "$out/baseline/list.txt"
  fi
done < "$out/baseline/named.txt"
if [[ -s $out/baseline/list.txt ]]; then
  python3 "$root/dv/run_tests.py" --root "$root" --out "$out/baseline/test" \
    --list "$out/baseline/list.txt" --known /dev/null --jobs "$jobs" \
    --results "$out/baseline/results.txt" --timeout "$timeout" \
    > "$out/baseline/run.log" 2>&1 || true
fi

# Objects of the unmutated builds that the mutant left unchanged are reused.
# The results file of make test sits beside its obj folder.
reuse=(--reuse "$out/baseline/test/obj")
if [[ -n $given ]]; then
  reuse+=(--reuse "$(dirname "$given")/obj")
fi

# Rows whose testbenches take longest to build start first.
declare -A build_seconds=()
if [[ -f $root/dv/tests/durations.txt ]]; then
  while read -r build test _ seconds; do
    if [[ $test == - ]]; then
      build_seconds[$build]=${seconds%.*}
    fi
  done < <(grep -v '^#' "$root/dv/tests/durations.txt")
fi
for id in "${ids[@]}"; do
  cost=0
  for build in $(tr ';' '\n' <<< "${test_of[$id]}" | awk 'NF { print $1 }' | sort -u); do
    cost=$((cost + ${build_seconds[$build]:-0}))
  done
  echo "$cost $id"
done | sort -k1,1nr -s | cut -d' ' -f2 > "$out/order.txt"
mapfile -t order < "$out/order.txt"

running=0
launch() {
  run_case "$@" &
  running=$((running + 1))
  if [[ $running -ge $parallel ]]; then
    wait -n || true
    running=$((running - 1))
  fi
}
for id in "${order[@]}"; do
  launch "$id" "${file_of[$id]}" "${line_of[$id]}" "${old_of[$id]}" "${new_of[$id]}" "${test_of[$id]}"
done
wait

# Survivors listed for a proof get one, each with two solvers running
parallel=$(((jobs + 1) / 2))
running=0
for id in "${ids[@]}"; do
  if [[ -n ${proof_of[$id]+set} && $(cat "$out/$id/status" 2> /dev/null) == PASS ]]; then
    prove_case "$id" "${file_of[$id]}" &
    running=$((running + 1))
    if [[ $running -ge $parallel ]]; then
      wait -n || true
      running=$((running - 1))
    fi
  fi
done
wait

# -----------------------------------------------------------------------------
# Report
# -----------------------------------------------------------------------------
status_of() {
  cat "$out/$1/status" 2> /dev/null || echo ERROR
}

status=0
while read -r test; do
  if ! grep -qxF "PASS $test" "$out/baseline/results.txt" ${given:+"$given"}; then
    echo "mutants: test '$test' fails without a mutant, see $out/baseline"
    status=1
  fi
done < "$out/baseline/named.txt"

killed=0 survived=0 waived=0 proved=0 timeouts=0 unbuilt=0 gone=0
for id in "${ids[@]}"; do
  case $(status_of "$id") in
    FAIL) result="killed"; killed=$((killed + 1)) ;;
    PASS)
      proof=$(cat "$out/$id/proof" 2> /dev/null || true)
      if [[ -n ${proof_of[$id]+set} && $proof == PROVED ]]; then
        if [[ -n ${invariant_of[$id]+set} ]]; then
          result="survived, proved equivalent by k-induction: ${proof_of[$id]}"
        else
          result="survived, proved equivalent by eqy: ${proof_of[$id]}"
        fi
        proved=$((proved + 1))
      elif [[ -n ${reason_of[$id]+set} ]]; then
        result="survived, waived: ${reason_of[$id]}"
        waived=$((waived + 1))
      elif [[ -n ${proof_of[$id]+set} ]]; then
        result="SURVIVED, $proof"
        survived=$((survived + 1))
      else
        result="SURVIVED"
        survived=$((survived + 1))
      fi
      ;;
    TIMEOUT) result="TIMEOUT, not a kill"; timeouts=$((timeouts + 1)) ;;
    NOBUILD) result="DOES NOT BUILD, remove the row"; unbuilt=$((unbuilt + 1)) ;;
    GONE) result="LINE GONE, remove the row"; gone=$((gone + 1)) ;;
    *) result="ERROR, see $out/$id"; unbuilt=$((unbuilt + 1)) ;;
  esac
  printf '%-5s %-32s %-20s %s\n' "$id" "${file_of[$id]}:${line_of[$id]}" "${operator_of[$id]}" "$result"
done

if [[ ${#reason_of[@]} -gt 2 ]]; then
  echo "mutants: ${#reason_of[@]} waivers, at most 2 are allowed"
  status=1
fi
if ((survived + timeouts + unbuilt + gone > 0)); then
  status=1
fi
echo "mutants: $killed killed, $survived survived, $proved proved equivalent, $waived waived," \
  "$timeouts timed out," \
  "$unbuilt did not build, $gone lines gone"
exit $status
