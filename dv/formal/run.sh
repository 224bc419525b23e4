#!/usr/bin/env bash
# Runs every SymbiYosys proof and the simulations that run the same properties as concurrent SVA.
set -u -o pipefail
here=$(cd "$(dirname "$0")" && pwd)
root=$(cd "$here/../.." && pwd)
cd "$root" || exit 1
# shellcheck source=dv/lib.sh
. dv/lib.sh
amb_build_dir
amb_ccache
out=$(realpath -m "$BUILD_DIR/formal")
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

# JOBS
# Every proof and every SVA twin is one job, and JOBS of them run side by side; each writes its
# result line to a file, and the lines are printed in the order of the jobs.
jobs_max=${FORMAL_JOBS:-${JOBS:-2}}
results=$out/results
rm -rf "$results"
mkdir -p "$results"
items=()

# CPU seconds (user and system) of the finished children of this job since its last call. The
# times builtin has to run in the job's own shell, so it writes to a file of its own process.
cpu=0
cpu_last=0
cpu_since() {
  amb_cpu "$results/cpu.$BASHPID" 1
  cpu=$(awk -v a="$amb_cpu_seconds" -v b="$cpu_last" 'BEGIN { printf "%.1f", a - b }')
  cpu_last=$amb_cpu_seconds
}

# PROOFS
# A task passes only when SymbiYosys reports PASS. A timeout, an unknown status or a missing
# summary is a failure. The tasks of the .sby files are taken in turn, one from each file, and
# each file lists its longest tasks first, so that the two runners do not end on one long proof.
proof() {
  local sby=$1 task=$2
  local name=${sby%.sby}
  local log="$out/${name}_$task.log"
  # Each task has its own prefix, so tasks of one file never share a status database.
  local args=(--prefix "$out/${name}_$task" -f "$sby")
  [ "$task" = default ] || args+=("$task")
  local start
  start=$(date +%s)
  (cd "$here" && timeout "$TIMEOUT" sby "${args[@]}") >"$log" 2>&1
  local seconds=$(($(date +%s) - start))
  cpu_since
  local summary mode bound scope
  summary=$(grep -E 'DONE \(' "$log" | tail -n 1)
  mode=$(option "$here/$sby" "$task" mode)
  bound=$(option "$here/$sby" "$task" depth)
  case "$mode" in
    prove) scope="unbounded" ;;
    cover) scope="cover, depth ${bound:-?}" ;;
    *) scope="bounded, depth ${bound:-?}" ;;
  esac
  if [[ "$summary" == *"DONE (PASS"* ]]; then
    echo "PASS formal $name $task ($scope, ${seconds}s, $cpu CPU s)"
  else
    echo "FAIL formal $name $task ($scope, ${seconds}s, $cpu CPU s): ${summary:-no result} (log: $log)"
  fi
}

sby_files=()
for sby in "$here"/*.sby; do
  [ -e "$sby" ] && sby_files+=("$(basename "$sby")")
done
if [ ${#sby_files[@]} -eq 0 ]; then
  result FAIL "formal: no .sby files in $here"
fi
declare -A task_lists
longest=0
for sby in "${sby_files[@]}"; do
  tasks=$(awk '/^\[tasks\]/ {on = 1; next} /^\[/ {on = 0} on && NF {print $1}' "$here/$sby")
  [ -n "$tasks" ] || tasks=default
  task_lists[$sby]=$tasks
  count=$(echo "$tasks" | wc -w)
  [ "$count" -gt "$longest" ] && longest=$count
done
for ((i = 1; i <= longest; i++)); do
  for sby in "${sby_files[@]}"; do
    task=$(echo ${task_lists[$sby]} | cut -d' ' -f"$i")
    [ -n "$task" ] && items+=("proof $sby $task")
  done
done

# SVA TWINS
# The same properties as concurrent SVA, in Verilator on random traffic with the RTL's own
# assertions on. They are built as the unit benches are (amb_unit_build, one make job), so a twin
# that equals a unit bench of make test comes from the compiler cache of the build folder: the
# network twins are dv/unit/network's two configurations, unoptimised as there. The others keep
# Verilator's default optimisation, because at -O0 their runs took what the compiles saved.
rtl=$root/rtl
sva_run() {
  local label=$1
  local top=$2
  local opt=$3
  shift 3
  local dir="$out/sva_$label"
  if ! JOBS=1 amb_unit_build "$dir" "$top" "$opt" -Wno-fatal "$@"; then
    cpu_since
    echo "FAIL sva $label ($cpu CPU s): $amb_unit_error"
    return
  fi
  "$dir/obj/tb" >"$dir/run.log" 2>&1
  cpu_since
  if grep -q '^TEST PASSED' "$dir/run.log"; then
    echo "PASS sva $label ($cpu CPU s): $(sed -n 's/^TEST PASSED [^:]*: //p' "$dir/run.log")"
  else
    echo "FAIL sva $label ($cpu CPU s): $(grep -m1 -E '^TEST FAILED|%Error|Assertion' "$dir/run.log")"
  fi
}
fifo_sva() {
  local collars=$1 depth=$2 seed=$3
  sva_run "fifo_n${collars}_d$depth" tb_amb_fail_fifo_sva -Os -GNUM_COLLARS="$collars" -GDEPTH="$depth" \
    -GSEED="$seed" "$rtl/pkg/amb_pkg.sv" "$rtl/common/amb_ram_1r1w.sv" "$rtl/common/amb_skid.sv" \
    "$rtl/hub/amb_fail_fifo.sv" "$here/fifo/amb_fail_fifo_check.sv" "$here/fifo/tb_amb_fail_fifo_sva.sv"
}
online_sva() {
  local latency=$1 dual=$2 seed=$3
  sva_run "online_lat${latency}_dual$dual" tb_amb_online_sva -Os -GLATENCY="$latency" -GDUAL="$dual" \
    -GSEED="$seed" "$rtl/pkg/amb_pkg.sv" "$rtl/collar/amb_addr_scramble.sv" \
    "$rtl/collar/amb_word_cam.sv" "$rtl/collar/amb_repair_steer.sv" \
    "$rtl/collar/amb_scrub.sv" "$rtl/collar/amb_transparent.sv" "$rtl/collar/amb_collar_ecc.sv" \
    "$rtl/collar/amb_collar_port.sv" \
    "$here/online/amb_online_shell.sv" "$here/online/amb_online_wait.sv" \
    "$here/online/amb_online_check.sv" "$here/online/amb_online_traffic.sv" \
    "$here/online/tb_amb_online_sva.sv"
}
scrub_sva() {
  local latency=$1 dual=$2 whole=$3 seed=$4
  sva_run "scrub_lat${latency}_dual${dual}_whole$whole" tb_amb_scrub_sva -Os -GLATENCY="$latency" \
    -GDUAL="$dual" -GWHOLE="$whole" -GSEED="$seed" "$rtl/pkg/amb_ecc_pkg.sv" "$rtl/pkg/amb_pkg.sv" \
    "$rtl/collar/amb_addr_scramble.sv" "$rtl/collar/amb_word_cam.sv" \
    "$rtl/collar/amb_repair_steer.sv" "$rtl/collar/amb_ecc_enc.sv" "$rtl/collar/amb_ecc_dec.sv" \
    "$rtl/collar/amb_scrub.sv" "$rtl/collar/amb_transparent.sv" "$rtl/collar/amb_collar_ecc.sv" \
    "$rtl/collar/amb_collar_port.sv" \
    "$here/online/amb_online_shell.sv" "$here/online/amb_scrub_code_pkg.sv" \
    "$here/online/amb_online_wait.sv" "$here/online/amb_scrub_check.sv" \
    "$here/online/amb_online_traffic.sv" "$here/online/tb_amb_scrub_sva.sv"
}
ecc_sva() {
  local width=$1 lanes=$2 seed=$3
  sva_run "ecc_d${width}_l$lanes" tb_amb_ecc -Os -GWIDTH="$width" -GLANES="$lanes" -GSEED="$seed" \
    "$rtl/pkg/amb_pkg.sv" "$rtl/pkg/amb_ecc_pkg.sv" "$rtl/collar/amb_ecc_enc.sv" \
    "$rtl/collar/amb_ecc_dec.sv" "$here/ecc/amb_ecc_check.sv" "$root/dv/unit/ecc/tb_amb_ecc.sv"
}
network_sva() {
  local collars=$1 access=$2 status=$3 seed=$4
  sva_run "network_n${collars}_a$access" tb_amb_net_sva -O0 -GNUM_COLLARS="$collars" \
    -GACCESS_W="$access" -GSTATUS_W="$status" -GSEED="$seed" "$rtl/pkg/amb_pkg.sv" \
    "$rtl/common/amb_sync.sv" "$rtl/hub/amb_sib.sv" "$rtl/hub/amb_tap_network.sv" \
    "$rtl/hub/amb_tap.sv" "$here/network/amb_net_formal.sv" \
    "$here/network/tb_amb_net_sva.sv"
}
for config in "3 4 1" "2 4 2" "16 8 3"; do
  items+=("fifo_sva $config")
done
for config in "1 0 1" "2 0 2" "1 1 3" "2 1 4"; do
  items+=("online_sva $config")
done
for config in "1 0 0 11" "2 0 0 12" "1 1 0 13" "2 0 1 14"; do
  items+=("scrub_sva $config")
done
for config in "128 2 5" "64 2 6" "32 2 7" "16 2 8"; do
  items+=("ecc_sva $config")
done
# The proof's small network and a two-bank one with the shipped register widths
for config in "2 10 2 21" "9 58 32 22"; do
  items+=("network_sva $config")
done

# RUN
for i in "${!items[@]}"; do
  while [ "$(jobs -rp | wc -l)" -ge "$jobs_max" ]; do
    wait -n
  done
  # shellcheck disable=SC2086
  ${items[i]} >"$results/$i.txt" 2>&1 &
done
wait
for i in "${!items[@]}"; do
  line=$(grep -m1 -E '^(PASS|FAIL) ' "$results/$i.txt" 2>/dev/null)
  if [ -n "$line" ]; then
    result "${line%% *}" "${line#* }"
  else
    result FAIL "${items[i]}: no result (log: $results/$i.txt)"
  fi
done

echo "$passed passed, $failed failed"
[ "$failed" -eq 0 ]
