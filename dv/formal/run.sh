#!/usr/bin/env bash
# Runs every SymbiYosys proof and the simulations that run the same properties as concurrent SVA.
set -u -o pipefail
here=$(cd "$(dirname "$0")" && pwd)
root=$(cd "$here/../.." && pwd)
out=$(realpath -m "${BUILD_DIR:-$root/build}/formal")
TIMEOUT=${FORMAL_TIMEOUT:-900}
mkdir -p "$out"
passed=0
failed=0

result() {
  if [ "$1" = PASS ]; then
    passed=$((passed + 1))
  else
    failed=$((failed + 1))
  fi
  echo "$1 $2"
}

# Value of an option for one task, from untagged lines or lines tagged with the task or its groups
option() {
  local sby=$1
  local task=$2
  local key=$3
  local tags
  tags=" $(awk -v t="$task" '/^\[tasks\]/ {on = 1; next} /^\[/ {on = 0} on && $1 == t' "$sby") "
  sed -n '/^\[options\]/,/^\[/p' "$sby" | while read -r first second third; do
    if [ "$first" = "$key" ]; then
      echo "$second"
    elif [ "$second" = "$key" ] && [[ "$tags" == *" ${first%:} "* ]]; then
      echo "$third"
    fi
  done | tail -n 1
}

# PROOFS
# A task passes only when SymbiYosys reports PASS. A timeout, an unknown status or a missing
# summary is a failure.
cd "$here" || exit 1
sby_files=(*.sby)
if [ ! -e "${sby_files[0]}" ]; then
  result FAIL "formal: no .sby files in $here"
fi
for sby in "${sby_files[@]}"; do
  [ -e "$sby" ] || continue
  name=${sby%.sby}
  tasks=$(awk '/^\[tasks\]/ {on = 1; next} /^\[/ {on = 0} on && NF {print $1}' "$sby")
  [ -n "$tasks" ] || tasks=default
  for task in $tasks; do
    log="$out/${name}_$task.log"
    args=(--prefix "$out/$name" -f "$sby")
    [ "$task" = default ] || args+=("$task")
    start=$(date +%s)
    timeout "$TIMEOUT" sby "${args[@]}" >"$log" 2>&1
    seconds=$(($(date +%s) - start))
    summary=$(grep -E 'DONE \(' "$log" | tail -n 1)
    mode=$(option "$sby" "$task" mode)
    bound=$(option "$sby" "$task" depth)
    case "$mode" in
      prove) scope="unbounded" ;;
      cover) scope="cover, depth ${bound:-?}" ;;
      *) scope="bounded, depth ${bound:-?}" ;;
    esac
    if [[ "$summary" == *"DONE (PASS"* ]]; then
      result PASS "formal $name $task ($scope, ${seconds}s)"
    else
      result FAIL "formal $name $task ($scope, ${seconds}s): ${summary:-no result} (log: $log)"
    fi
  done
done

# SVA TWINS
# The same properties as concurrent SVA, in Verilator on random traffic with the RTL's own
# assertions on
rtl=$root/rtl
sva_run() {
  local label=$1
  local top=$2
  shift 2
  local dir="$out/sva_$label"
  mkdir -p "$dir"
  if ! verilator --binary --timing --assert -Wno-fatal --top-module "$top" "$@" --build-jobs 2 \
    -Mdir "$dir/obj" -o tb >"$dir/build.log" 2>&1; then
    result FAIL "sva $label: $(grep -m1 -E '%Error|error:' "$dir/build.log")"
    return
  fi
  "$dir/obj/tb" >"$dir/run.log" 2>&1
  if grep -q '^TEST PASSED' "$dir/run.log"; then
    result PASS "sva $label: $(sed -n 's/^TEST PASSED [^:]*: //p' "$dir/run.log")"
  else
    result FAIL "sva $label: $(grep -m1 -E '^TEST FAILED|%Error|Assertion' "$dir/run.log")"
  fi
}

fifo_sources=("$rtl/pkg/amb_pkg.sv" "$rtl/common/amb_ram_1r1w.sv" "$rtl/common/amb_skid.sv"
  "$rtl/hub/amb_fail_fifo.sv" "$here/fifo/amb_fail_fifo_check.sv"
  "$here/fifo/tb_amb_fail_fifo_sva.sv")
for config in "3 4 1" "2 4 2" "16 8 3"; do
  read -r collars depth seed <<<"$config"
  sva_run "fifo_n${collars}_d$depth" tb_amb_fail_fifo_sva -GNUM_COLLARS="$collars" -GDEPTH="$depth" \
    -GSEED="$seed" "${fifo_sources[@]}"
done

online_sources=("$rtl/pkg/amb_pkg.sv" "$rtl/collar/amb_addr_scramble.sv" "$rtl/collar/amb_word_cam.sv"
  "$rtl/collar/amb_repair_steer.sv" "$rtl/collar/amb_transparent.sv" "$rtl/collar/amb_collar_port.sv"
  "$here/online/amb_online_shell.sv" "$here/online/amb_online_check.sv"
  "$here/online/tb_amb_online_sva.sv")
for config in "1 0 1" "2 0 2" "1 1 3" "2 1 4"; do
  read -r latency dual seed <<<"$config"
  sva_run "online_lat${latency}_dual$dual" tb_amb_online_sva -GLATENCY="$latency" -GDUAL="$dual" \
    -GSEED="$seed" "${online_sources[@]}"
done

echo "$passed passed, $failed failed"
[ "$failed" -eq 0 ]
