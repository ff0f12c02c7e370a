#!/usr/bin/env bash
set -u

here=$(cd "$(dirname "$0")" && pwd)
root=$(cd "$here/../.." && pwd)
work=${1:-$root/build/formal/faults}
limit=${FORMAL_TIMEOUT:-900}

# name, proof file, task, edit of rtl/kc_qr_rstore.sv
faults=(
  "no_carry|kc_qr_rstore_exp.sby|prove|s/exp_shift_q\[5\] <= exp_base_q + QrOutExpW'(max_carry);/exp_shift_q[5] <= exp_base_q;/"
  "no_carry_reset|kc_qr_rstore_exp.sby|bmc|s/exp_shift_q\[5\] <= exp_base_q + QrOutExpW'(max_carry);/exp_shift_q[5] <= exp_base_q;/"
  "round_full_unit|kc_qr_rstore_exp.sby|bmc|s/(QrElemW + 1)'(1) << (shift - QrOutExpW'(1));/(QrElemW + 1)'(1) << shift;/"
  "z_first_row|kc_qr_rstore_exp.sby|bmc|s/bit_length(QrLengthInW'(exp_z_bits_q))/bit_length(QrLengthInW'(exp_z_q[0]))/"
  "group_dropped|kc_qr_rstore.sby|outcome|s/max3(exp_group_q\[0\], exp_group_q\[1\], exp_group_q\[2\])/max3(exp_group_q[0], exp_group_q[1], exp_group_q[1])/"
)

status=0
for fault in "${faults[@]}"; do
  IFS='|' read -r name proof task edit <<< "$fault"
  dir=$work/$name
  rm -rf "$dir" && mkdir -p "$dir/rtl" "$dir/dv/formal"
  cp "$root"/rtl/*.sv "$root"/rtl/*.svh "$dir/rtl/"
  cp "$here"/kc_qr_rstore*.sby "$here"/kc_qr_rstore*.sv "$dir/dv/formal/"
  sed -i "$edit" "$dir/rtl/kc_qr_rstore.sv"
  if cmp -s "$root/rtl/kc_qr_rstore.sv" "$dir/rtl/kc_qr_rstore.sv"; then
    echo "$name: the fault does not apply"
    status=1
    continue
  fi

  # the bmc runs check the result assertions alone from reset, through the cover task's setup
  if [ "$task" = bmc ]; then
    sed -i 's/^cover: mode cover/cover: mode bmc/' "$dir/dv/formal/$proof"
    task=cover
  fi

  start=$(date +%s)
  (cd "$dir/dv/formal" && timeout "$limit" sby -f -d "$dir/run" "$proof" "$task" > "$dir/sby.log" 2>&1)
  seconds=$(( $(date +%s) - start ))

  # caught only by a failed assertion, never by a time-out or an error
  failed=$(grep -o 'failed assertion [^ ]*' "$dir/sby.log" | sed 's/failed assertion //' | sort -u | tr '\n' ' ')
  if [ -n "$failed" ]; then
    echo "$name: caught in ${seconds}s by $failed"
  else
    echo "$name: not caught ($(cut -d' ' -f1 "$dir/run/status" 2>/dev/null || echo no status), ${seconds}s)"
    status=1
  fi
done
exit $status
