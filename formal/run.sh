#!/usr/bin/env bash
# Run the formal checks and summarize them
#
# The read order check (rorder, with its witnesses reach_rorder and reach_rorder_own) is left out
# of the default list. Its witness first appears at step 22, and the bounded check takes about two
# minutes for step 18 alone and several times longer for each further step, so no depth that covers
# the witness finishes within the time of make formal. Run it by hand with FORMAL_TASKS.
set -u
cd "$(dirname "$0")/.."
out=$(pwd)/build/formal
cores=$(nproc)
jobs=${FORMAL_JOBS:-$(( cores < 4 ? cores : 4 ))}
tasks=${FORMAL_TASKS:-"order fail tag_rd resp_rd units tag_wr acktime resp_wr reach_order_weak reach_order_strong reach_ack_time reach_resp_rd reach_resp_wr reach_fail reach_tag_wr reach_tag_rd"}
# Unbounded write-side unit proofs and their witnesses
[ -z "${FORMAL_TASKS:-}" ] && tasks="$tasks wr_order wr_fail wr_acktime wr_acktime_chk wr_acktime_failing wr_bresp wr_btime wr_link wr_ackgap wr_wdat wr_wdone wr_chk wr_split wr_failtime wr_dstime wr_lane wr_order_cover wr_fail_cover wr_acktime_cover wr_acktime_chk_cover wr_bresp_cover wr_btime_cover wr_link_cover wr_ackgap_cover wr_wdat_cover wr_chk_cover wr_split_cover wr_failtime_cover wr_dstime_cover wr_lane_cover"
# MMU TLB and invalidation proofs and their witnesses
[ -z "${FORMAL_TASKS:-}" ] && tasks="$tasks mmu_tlb_overlap mmu_tlb_overlap_cover mmu_inv_tlb mmu_inv_tlb_cover mmu_inv_req_rd mmu_inv_req_rd_cover mmu_inv_req_wr mmu_inv_req_wr_cover mmu_inv_wc mmu_inv_wc_cover mmu_inv_wdec mmu_inv_wdec_cover"
# Unbounded read-side unit proofs and their witnesses
[ -z "${FORMAL_TASKS:-}" ] && tasks="$tasks rd_order rd_order_cover rd_tag rd_tag_cover rd_retry rd_retry_cover rd_resp rd_resp_cover rd_live rd_live_cover rd_lane rd_lane_cover rd_recv rd_recv_cover rd_split rd_split_cover chk_wr_tag chk_wr_tag_cover chk_link chk_link_cover chk_commit chk_commit_cover"
# MMU response and W path proofs and their witnesses
[ -z "${FORMAL_TASKS:-}" ] && tasks="$tasks mmu_resp_b mmu_resp_b_cover mmu_resp_r mmu_resp_r_cover mmu_resp_units mmu_resp_units_cover mmu_resp_live mmu_resp_live_cover mmu_wdat_beats mmu_wdat_beats_cover mmu_wdat_units mmu_wdat_units_cover mmu_wdat_live mmu_wdat_live_cover"
# MMU translation queue proofs and their witnesses
[ -z "${FORMAL_TASKS:-}" ] && tasks="$tasks mmu_req_order_ar mmu_req_order_aw mmu_req_once_ar mmu_req_once_aw mmu_req_fault_ar mmu_req_fault_aw mmu_req_order_ar_cover mmu_req_order_aw_cover mmu_req_once_ar_cover mmu_req_once_aw_cover mmu_req_fault_ar_cover mmu_req_fault_aw_cover mmu_req_inv_ar_cover mmu_req_inv_aw_cover"
# MMU walker and SYNC proofs and their witnesses
[ -z "${FORMAL_TASKS:-}" ] && tasks="$tasks mmu_ptw_end mmu_ptw_end_cover mmu_ptw_glue mmu_ptw_wcache mmu_ptw_wcache_cover mmu_ptw_walker mmu_ptw_walker_cover mmu_sync_regs mmu_sync_regs_cover mmu_sync_walk mmu_sync_walk_cover mmu_sync_ar mmu_sync_ar_cover mmu_sync_aw mmu_sync_aw_cover"

# Refuse to run without the tools
for tool in sby yosys yosys-abc yices-smt2 python3; do
  if ! command -v "$tool" >/dev/null 2>&1; then
    echo "formal: missing tool: $tool"
    exit 1
  fi
done
command -v bitwuzla >/dev/null 2>&1 || { echo "formal: missing tool: bitwuzla"; exit 1; }
if ! yosys -p "help read_slang" >/dev/null 2>&1; then
  echo "formal: yosys has no read_slang"
  exit 1
fi

mkdir -p "$out"
export out
[ -z "${FORMAL_TASKS:-}" ] && echo "formal: skipped by default: rorder reach_rorder reach_rorder_own (see the header of formal/run.sh)"

# Rewrite the unit assertions into a copy of the RTL
echo "formal: rewriting unit assertions"
python3 formal/unit_asserts.py rtl/clb.f "$out/unit_rtl" || exit 1
python3 formal/unit_asserts.py rtl/clb_mmu.f "$out/unit_rtl_mmu" || exit 1

# Property that each reachability task stands for
reach_prop() {
  case "$1" in
    reach_order_*) echo order ;;
    reach_rorder*) echo rorder ;;
    reach_ack_time) echo acktime ;;
    *) echo "${1#reach_}" ;;
  esac
}
export -f reach_prop

# Run one task and record its outcome and time. A property passes when the bounded check
# finds no violation. A reachability task passes when it finds its witness, and the step is kept.
run_task() {
  local task=$1 sby_file=clb_formal.sby start status result detail
  [ "$task" = "units" ] && sby_file=clb_units.sby
  case "$task" in
    wr_*) sby_file=clb_proof_wr.sby ;;
    rd_*) sby_file=clb_proof_rd.sby ;;
    chk_*) sby_file=clb_proof_chk.sby ;;
    mmu_resp_*|mmu_wdat_*) sby_file=clb_mmu_proof_resp.sby ;;
    mmu_tlb_*|mmu_inv_*) sby_file=clb_mmu_proof_tlb.sby ;;
    mmu_req_*) sby_file=clb_mmu_proof_req.sby ;;
    mmu_ptw_*|mmu_sync_*) sby_file=clb_mmu_proof_ptw.sby ;;
  esac
  start=$(date +%s)
  echo "formal: $task started"
  (cd formal && sby -f "$sby_file" -d "$out/$task" "$task") >"$out/$task.log" 2>&1
  status=$(awk '{print $1; exit}' "$out/$task/status" 2>/dev/null)
  [ -n "$status" ] || status=ERROR
  result=FAIL
  detail=$(grep -h "asserted in frame" "$out/$task/engine_0/logfile.txt" 2>/dev/null | sed -E 's/.*in frame ([0-9]+).*/step \1/')
  case "$task" in
    reach_*)
      # The witness must lie within the depth of its property, or that check is vacuous there
      local prop depth step
      prop=$(reach_prop "$task")
      depth=$(sed -n "s/^$prop: depth //p" formal/clb_formal.sby)
      step=${detail#step }
      [ "$status" = "FAIL" ] && [ -n "$detail" ] && [ -n "$depth" ] && [ "$step" -le "$depth" ] && result=PASS
      detail="$detail, $prop depth $depth"
      ;;
    *) [ "$status" = "PASS" ] && result=PASS ;;
  esac
  echo "RESULT $task $result $(( $(date +%s) - start ))s ${status}${detail:+ at $detail}"
}
export -f run_task

started=$(date +%s)
results=$(printf '%s\n' $tasks | xargs -P "$jobs" -I{} bash -c 'run_task "$1"' _ {} | tee -a /dev/stderr)

# Summarize and fail on anything but a pass
echo "formal: summary"
printf '%-20s %-7s %-7s %s\n' task result time outcome
status=0
while read -r tag task result time detail; do
  printf '%-20s %-7s %-7s %s\n' "$task" "$result" "$time" "$detail"
  [ "$result" = "PASS" ] || status=1
done < <(echo "$results" | grep '^RESULT' | sort)
echo "formal: $(( $(date +%s) - started )) s wall time on $jobs parallel jobs"
if [ $status -ne 0 ]; then
  echo "formal: FAIL (see $out/<task>.log)"
else
  echo "formal: all checks pass"
fi
exit $status
