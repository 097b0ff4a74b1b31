#!/usr/bin/env bash
# Runs the SymbiYosys proofs (proofs), the planted faults (faults) or both (all) and
# prints one PASS or FAIL line per property or fault. Every proof run that does not end
# in PASS (a counterexample, a failed induction, an error or a time-out) fails its
# properties, and a fault passes only when its own property fails.
set -u

mode=${1:-proofs}
out=${FORMAL_OUT:-build/formal}
jobs=${FORMAL_JOBS:-$(nproc)}
limit=${FORMAL_TIMEOUT:-1800}
mkdir -p "$out"
case $mode in
  proofs | faults | all) ;;
  *)
    echo "FAIL formal/mode (unknown mode $mode)"
    echo "formal: 0 passed, 1 failed"
    exit 1
    ;;
esac

seq_sb_props="sb_raw_safe sb_war_waw_safe sb_pend_shrink sb_progress sb_cmp_empty sb_pend_match
  sb_ok_exact sb_pool sb_age_order"
lrb_props="lrb_alloc_order lrb_release_order lrb_count_bound lrb_fill_live lrb_done lrb_data lrb_off
  lrb_abort lrb_empty lrb_progress lrb_inv_pointers lrb_inv_entries lrb_inv_order lrb_inv_track"
slices=32

# One sby run: <sby file> <task> <work dir>; leaves <work dir>.status
run_sby() {
  local file=$1 task=$2 dir=$3
  timeout "$limit" sby -f "$file" -d "$dir" "$task" >"$dir.log" 2>&1
  if grep -q "DONE (PASS" "$dir.log"; then echo PASS >"$dir.status"; else echo FAIL >"$dir.status"; fi
}
export -f run_sby
export limit

passed=0
failed=0
report() {
  if [ "$1" = PASS ]; then passed=$((passed + 1)); else failed=$((failed + 1)); fi
  echo "$1 formal/$2"
}

start=$(date +%s)

if [ "$mode" = proofs ] || [ "$mode" = all ]; then
  rm -rf "$out/seq_sb" "$out/lrb"
  mkdir -p "$out/seq_sb" "$out/lrb"

  # The reorder buffer's proofs are the longest runs, so they start first. Scoreboard
  # slice 0 also proves the pool lemmas, and slices 1 to 31 assume them.
  {
    echo "formal/bv_lsu_lrb.sby prove_e8 $out/lrb/prove_e8"
    echo "formal/bv_lsu_lrb.sby prove $out/lrb/prove"
    echo "formal/bv_seq_sb.sby env $out/seq_sb/s0"
    for s in $(seq 1 $((slices - 1))); do
      sed "s/CHECK_SLICE=0/CHECK_SLICE=$s/" formal/bv_seq_sb.sby >"$out/seq_sb/s$s.sby"
      echo "$out/seq_sb/s$s.sby slice $out/seq_sb/s$s"
    done
  } | xargs -P "$jobs" -L 1 bash -c 'run_sby "$0" "$1" "$2"'

  bad_runs=$(grep -l FAIL "$out"/seq_sb/*.status 2>/dev/null | wc -l)
  runs=$(ls "$out"/seq_sb/*.status 2>/dev/null | wc -l)
  for p in $seq_sb_props; do
    if [ "$runs" -eq "$slices" ] && [ "$bad_runs" -eq 0 ]; then report PASS "$p"; else report FAIL "$p"; fi
  done
  lrb_status=PASS
  for run in prove prove_e8; do
    [ "$(cat "$out/lrb/$run.status" 2>/dev/null)" = PASS ] || lrb_status=FAIL
  done
  for p in $lrb_props; do
    report "$lrb_status" "$p"
  done
  [ "$bad_runs" -eq 0 ] || grep -h "failed assertion\|DONE" "$out"/seq_sb/*.log | sort -u | head -20
  [ "$lrb_status" = PASS ] || grep -h "failed assertion\|DONE" "$out"/lrb/*.log | sort -u | head -20
fi

if [ "$mode" = faults ] || [ "$mode" = all ]; then
  # Each fault must make its own property fail
  rm -rf "$out/faults"
  mkdir -p "$out/faults"
  python3 formal/plant_fault.py list >"$out/faults/list"
  while read -r name prop depth file; do
    case $file in
      rtl/seq/*) python3 formal/plant_fault.py "$name" "$out/faults/bv_seq_sb/$name" \
        rtl/seq/bv_seq_older.v rtl/seq/bv_seq_sb.v ;;
      rtl/lsu/*) python3 formal/plant_fault.py "$name" "$out/faults/bv_lsu_lrb/$name" \
        rtl/lsu/bv_lsu_lrb.v rtl/lsu/bv_lsu_fifo.v rtl/lib/bv_ram_1r1w.v ;;
    esac
  done <"$out/faults/list"
  while read -r name prop depth file; do
    case $file in
      rtl/seq/*) echo "formal/bv_seq_sb.sby $name $out/faults/$name" ;;
      rtl/lsu/*) echo "formal/bv_lsu_lrb.sby $name $out/faults/$name" ;;
    esac
  done <"$out/faults/list" | xargs -P "$jobs" -L 1 bash -c 'run_sby "$0" "$1" "$2"'
  while read -r name prop depth file; do
    if grep -q "failed assertion .*$prop " "$out/faults/$name.log"; then
      report PASS "fault_$name"
    else
      report FAIL "fault_$name"
    fi
  done <"$out/faults/list"
fi

echo "formal run time: $(($(date +%s) - start)) s"
echo "formal: $passed passed, $failed failed"
[ "$failed" -eq 0 ]
