#!/usr/bin/env bash
# Protocol model checks
#
# Usage: model/run.sh [BUILD_DIR]. Each model is turned into C by rumur,
# compiled and run. The main models must pass. Each variant switches one
# bridge rule off and must fail, which shows that the checks can see the fault
# the rule prevents.
set -u

here="$(cd "$(dirname "$0")" && pwd)"
out="${1:-${TMPDIR:-/tmp}/clb_model}"
threads="${MODEL_THREADS:-4}"
mkdir -p "$out"

command -v rumur > /dev/null || { echo "rumur not found (Debian package rumur)"; exit 2; }

passed=0
failed=0

# Build and run one model; expect is pass or fail
check() {
  local name="$1" src="$2" expect="$3"
  shift 3
  local model="$out/$name.m"
  cp "$src" "$model"
  for edit in "$@"; do
    sed -i "s/$edit/" "$model"
  done
  echo "model $name: generating"
  if ! rumur --deadlock-detection stuck --pack-state off --threads "$threads" --output "$out/$name.c" "$model" > "$out/$name.gen.log" 2>&1; then
    echo "model $name: rumur failed, see $out/$name.gen.log"
    failed=$((failed + 1))
    return
  fi
  cc -O2 -mcx16 -o "$out/$name" "$out/$name.c" -lpthread || { failed=$((failed + 1)); return; }
  echo "model $name: checking"
  local start=$SECONDS
  timeout 300 "$out/$name" > "$out/$name.log" 2>&1
  local rc=$?
  local result
  if [ $rc -eq 124 ]; then
    result="timeout"
  elif grep -q "No error found" "$out/$name.log"; then
    result="pass"
  else
    result="fail"
  fi
  local states
  states="$(grep -Eo '[0-9]+ states, [0-9]+ rules fired' "$out/$name.log" | tail -1)"
  local why
  why="$(grep -A1 'error trace for the error' "$out/$name.log" | tail -1 | sed 's/^[[:space:]]*//')"
  if [ "$result" = "$expect" ]; then
    echo "model $name: $result as expected ($states, $((SECONDS - start)) s) $why"
    passed=$((passed + 1))
  else
    echo "model $name: $result, expected $expect ($states) $why; log in $out/$name.log"
    failed=$((failed + 1))
  fi
}

check msg "$here/clb_msg.m" pass
check msg_home4 "$here/clb_msg.m" pass "NT: 2;/NT: 4;"
check msg_no_inorder "$here/clb_msg.m" fail "ENFORCE_INORDER: true/ENFORCE_INORDER: false"
check msg_no_hold "$here/clb_msg.m" fail "ENFORCE_HOLD: true/ENFORCE_HOLD: false"
check msg_no_oldest "$here/clb_msg.m" fail "OLDEST_CREDIT: true/OLDEST_CREDIT: false"
check msg_fail_sent_early "$here/clb_msg.m" fail "FAIL_SENT_AFTER_HOLD: true/FAIL_SENT_AFTER_HOLD: false"
check wrpipe "$here/clb_wrpipe.m" pass
check wrpipe_alloc_misses_sent "$here/clb_wrpipe.m" fail "ALLOC_SEES_SENT: true/ALLOC_SEES_SENT: false"

# Directory home node: message model (two caches and one I/O requester; two
# I/O requesters with crossing write chains), and the coherence pipeline
check hn_msg "$here/clb_hn_msg.m" pass
check hn_msg_readonce "$here/clb_hn_msg.m" pass "rd: 0..0/rd: 1..2" "NREQ: 3;/NREQ: 2;"
check hn_msg_cu_drop "$here/clb_hn_msg.m" fail "CU_KEEPS_COPY: true/CU_KEEPS_COPY: false"
check hn_msg_absent_evict "$here/clb_hn_msg.m" fail "ABSENT_KEEPS_ENTRY: true/ABSENT_KEEPS_ENTRY: false"
check hn_msg_cross "$here/clb_hn_msg.m" pass "CROSS: false/CROSS: true" "NT: 3;/NT: 5;"
check hn_msg_cross_retry "$here/clb_hn_msg.m" fail "CROSS: false/CROSS: true" "NT: 3;/NT: 5;" "IO_FIFO: true/IO_FIFO: false"
check hn_pipe "$here/clb_hn_pipe.m" pass
check hn_pipe_no_set_hazard "$here/clb_hn_pipe.m" fail "SET_HAZARD: true/SET_HAZARD: false"
check hn_pipe_no_line_hazard "$here/clb_hn_pipe.m" fail "LINE_HAZARD: true/LINE_HAZARD: false"
check hn_pipe_no_end_forward "$here/clb_hn_pipe.m" fail "FORWARD_END: true/FORWARD_END: false"
check hn_pipe_victim_recorded "$here/clb_hn_pipe.m" fail "EXCLUDE_RECORDED: true/EXCLUDE_RECORDED: false"

echo "models: $passed passed, $failed failed"
[ "$failed" -eq 0 ]
