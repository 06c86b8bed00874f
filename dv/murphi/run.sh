#!/bin/bash
# Build and check the Murphi models with rumur. Fails if a model fails or a broken variant passes.
set -e

ROOT=$(cd "$(dirname "$0")/../.." && pwd)
SRC=$ROOT/dv/murphi
OUT=${MODEL_BUILD:-$ROOT/build/murphi}
mkdir -p "$OUT"

MBX=(NUM_MBX=1)
DEDUP=(NUM_MBX=1 NUM_FOREIGN=2 FOREIGN_RING=false MAX_TX_RESET=0 MAX_RX_RESET=0)
WRITE=(NUM_MBX=0 NUM_WRITE=2 ENTRIES=1 NUM_FOREIGN=0)
READ=(NUM_MBX=0 NUM_READ=2 ENTRIES=1 NUM_FOREIGN=0)

# RUNS
# name, model, expected result, constant overrides
RUNS=()
add() {
  local IFS=$'\t'
  RUNS+=("$*")
}

add proto_mbx kh_protocol pass "${MBX[@]}"
add proto_dedup kh_protocol pass "${DEDUP[@]}"
add proto_write kh_protocol pass "${WRITE[@]}"
add proto_read kh_protocol pass "${READ[@]}"

add proto_write_no_drain kh_protocol fail "${WRITE[@]}" RULE_DRAIN=false
add proto_mbx_no_drain kh_protocol fail "${MBX[@]}" RULE_DRAIN=false
add proto_mbx_short_drain kh_protocol fail "${MBX[@]}" "DRAIN=W + H + M"
add proto_write_newest_only kh_protocol fail "${WRITE[@]}" RULE_OLDER_DRAIN=false
add proto_mbx_newest_only kh_protocol fail "${MBX[@]}" RULE_OLDER_DRAIN=false
add proto_write_report_late kh_protocol fail "${WRITE[@]}" RULE_REPORT_FIRST=false
add proto_write_fabric_dup kh_protocol fail "${WRITE[@]}" FABRIC_DUP=true
add proto_write_no_hold_drop kh_protocol fail "${WRITE[@]}" RULE_HOLD_DROP=false
add proto_write_no_resend_hold kh_protocol fail "${WRITE[@]}" RULE_RESEND_HOLD=false
add proto_dedup_no_pending_way kh_protocol fail "${DEDUP[@]}" RULE_PENDING_WAY=false
add proto_dedup_no_way_margin kh_protocol fail "${DEDUP[@]}" RULE_WAY_MARGIN=false
add proto_mbx_no_pending_keep kh_protocol fail "${MBX[@]}" RULE_PENDING_KEEP=false
add proto_mbx_no_sweep_margin kh_protocol fail "${MBX[@]}" RULE_SWEEP_MARGIN=false
add proto_mbx_no_stop_at_depart kh_protocol fail "${MBX[@]}" RULE_STOP_AT_DEPART=false
add proto_mbx_no_inc_echo kh_protocol fail NUM_MBX=2 NUM_FOREIGN=0 RULE_INC_ECHO=false
add proto_read_one_inc kh_protocol fail "${READ[@]}" RULE_TWO_INC=false
add proto_read_no_close_drained kh_protocol fail "${READ[@]}" RULE_CLOSE_DRAINED=false
add proto_mbx_no_rx_quiet kh_protocol fail "${MBX[@]}" RULE_RX_QUIET=false
add proto_write_no_tx_quiet kh_protocol fail "${WRITE[@]}" RULE_TX_QUIET=false
add proto_mbx_no_nack_unknown kh_protocol fail "${MBX[@]}" RULE_NACK_UNKNOWN=false
add proto_mbx_no_older_sticky kh_protocol fail "${MBX[@]}" RULE_OLDER_STICKY=false
add proto_mbx_seen_by_age kh_protocol fail "${MBX[@]}" RULE_SEEN_ANSWER=false

add pipe kh_rel_pipe pass
add pipe_no_msg_fwd kh_rel_pipe fail RULE_MSG_FWD=false
add pipe_no_link_min kh_rel_pipe fail RULE_LINK_MIN=false
add pipe_no_drop_first kh_rel_pipe fail RULE_DROP_FIRST=false

# BUILD
# build <name> <model> <expected> [CONSTANT=value ...]
build() {
  local name=$1 model=$2
  shift 3
  local args=(-e '') kv
  for kv in "$@"; do
    args+=(-e "s/^\(  ${kv%%=*} *: \)[^;]*;/\1${kv#*=};/")
  done
  sed "${args[@]}" "$SRC/$model.m" > "$OUT/$name.m"
  for kv in "$@"; do
    if ! grep -q "^  ${kv%%=*} *: ${kv#*=};" "$OUT/$name.m"; then
      echo "FAIL $name: constant ${kv%%=*} not set"
      return 1
    fi
  done
  rumur --quiet --deadlock-detection off --output "$OUT/$name.c" "$OUT/$name.m"
  cc -O2 -mcx16 -o "$OUT/$name" "$OUT/$name.c" -lpthread
}

pids=()
for run in "${RUNS[@]}"; do
  IFS=$'\t' read -r -a fields <<< "$run"
  while [ "$(jobs -rp | wc -l)" -ge "$(nproc)" ]; do
    sleep 1
  done
  build "${fields[@]}" > "$OUT/${fields[0]}.build" 2>&1 &
  pids+=($!)
done
for i in "${!pids[@]}"; do
  if ! wait "${pids[$i]}"; then
    IFS=$'\t' read -r -a fields <<< "${RUNS[$i]}"
    cat "$OUT/${fields[0]}.build"
    echo "FAIL ${fields[0]}: build"
    exit 1
  fi
done

# CHECK
for run in "${RUNS[@]}"; do
  IFS=$'\t' read -r -a fields <<< "$run"
  name=${fields[0]}
  expect=${fields[2]}
  start=$SECONDS
  status=0
  timeout 600 "$OUT/$name" > "$OUT/$name.log" 2>&1 || status=$?

  # a failure counts only with an error trace, so a time-out or crash never passes as one
  if [ $status -eq 0 ] && grep -q 'No error found' "$OUT/$name.log"; then
    result=pass
  elif [ $status -eq 124 ]; then
    result=timeout
  elif grep -q 'error trace for' "$OUT/$name.log"; then
    result=fail
  else
    result=error
  fi
  states=$(grep -o '[0-9]* states' "$OUT/$name.log" | tail -1)
  reason=$(grep -A2 'error trace for' "$OUT/$name.log" | sed -n 3p | sed 's/^\s*//')
  printf '%-30s %-5s %4ds %16s  %s\n' "$name" "$result" $((SECONDS - start)) "$states" "$reason"
  if [ "$result" != "$expect" ]; then
    echo "FAIL $name: expected $expect"
    exit 1
  fi
done

echo "model: all checks passed"
