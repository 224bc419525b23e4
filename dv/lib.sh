# Shared by dv/run_tests.sh, dv/coverage/run.sh, dv/mutants/run_mutants.sh and the unit bench
# scripts. The runners source it from the repository root.

# BUILD FOLDER
# BUILD_DIR becomes absolute, so that the runners can change folder.
amb_build_dir() {
  BUILD_DIR=${BUILD_DIR:-build}
  case "$BUILD_DIR" in
    /*) ;;
    *) BUILD_DIR="$(pwd)/$BUILD_DIR" ;;
  esac
  export BUILD_DIR
}

# COMPILER CACHE
# Verilator's makefiles compile through $OBJCACHE. The cache lives in the build folder, so a
# fresh build folder starts cold. Without ccache the runners compile everything.
amb_ccache() {
  if [ -z "${OBJCACHE+x}" ] && command -v ccache >/dev/null 2>&1; then
    export OBJCACHE=ccache
    export CCACHE_DIR=${CCACHE_DIR:-$BUILD_DIR/ccache}
    export CCACHE_SLOPPINESS=${CCACHE_SLOPPINESS:-pch_defines,time_macros,include_file_mtime,include_file_ctime}
    export CCACHE_NOHASHDIR=1
    export CCACHE_MAXSIZE=${CCACHE_MAXSIZE:-20G}
  fi
}

# TEST LIST
# Lines of dv/tests/cases/*.list are "BUILD TESTNAME SEED", and "BUILD TESTNAME SEED regress" for
# a run that make regress takes instead of make test; blank lines and # comments are skipped.
# Fills amb_tests with "BUILD TESTNAME SEED" of the lines of SUITE (ci by default, regress, or
# all), filtered by TESTS (a regular expression on the name) and TEST_BUILDS (build numbers).
# Returns 1 after printing a malformed line.
amb_read_tests() {
  local list build name seed tag rest suite=${SUITE:-ci}
  amb_tests=()
  case "$suite" in
    ci | regress | all) ;;
    *)
      echo "FAIL SUITE is '$suite', not ci, regress or all"
      return 1
      ;;
  esac
  for list in dv/tests/cases/*.list; do
    [ -f "$list" ] || continue
    while read -r build name seed tag rest; do
      case "$build" in
        '' | \#*) continue ;;
      esac
      if [ -z "${name:-}" ] || [ -z "${seed:-}" ] || [ -n "$rest" ] ||
        { [ -n "$tag" ] && [ "$tag" != regress ]; }; then
        echo "FAIL $list: malformed line '$build $name $seed $tag $rest'"
        return 1
      fi
      if [ "$suite" = ci ] && [ -n "$tag" ]; then continue; fi
      if [ "$suite" = regress ] && [ -z "$tag" ]; then continue; fi
      if [ -n "${TESTS:-}" ] && ! [[ "$name" =~ $TESTS ]]; then continue; fi
      if [ -n "${TEST_BUILDS:-}" ] && ! [[ " $TEST_BUILDS " == *" $build "* ]]; then continue; fi
      amb_tests+=("$build $name $seed")
    done <"$list"
  done
}

# UNIT BENCHES
# Every dv/unit/<name>/run.sh builds and runs its own bench. Fills amb_units with the benches
# named by UNITS ("all" by default, "none" for none) and amb_units_missing with folders that have
# no run.sh.
amb_read_units() {
  local dir name
  amb_units=()
  amb_units_missing=()
  for dir in dv/unit/*/; do
    [ -d "$dir" ] || continue
    name=$(basename "$dir")
    if [ "${UNITS:-all}" != all ] && ! [[ " ${UNITS:-} " == *" $name "* ]]; then continue; fi
    if [ -f "$dir/run.sh" ]; then
      amb_units+=("$name")
    else
      amb_units_missing+=("$name")
    fi
  done
}

# CPU SECONDS
# amb_cpu FILE [DECIMALS] sets amb_cpu_seconds to the user and system seconds of the finished
# children of the calling shell, truncated to whole seconds or with DECIMALS places. The times
# builtin must run in that shell, not in a command substitution, so it writes to FILE first.
amb_cpu() {
  times >"$1"
  amb_cpu_seconds=$(tail -n 1 "$1" | awk -v places="${2:-0}" '
    { t = 0; for (i = 1; i <= 2; i++) { split($i, a, /[ms]/); t += a[1] * 60 + a[2] } }
    END { if (places == 0) printf "%d", t; else printf "%." places "f", t }')
}

# UNIT BENCH BUILD
# amb_unit_build DIR TOP OPT ARGUMENT... compiles bench TOP into DIR/obj/tb, with its log in
# DIR/build.log and OPT as the optimisation of the per-cycle C++. The other arguments (warnings,
# X handling, parameters and sources) go to Verilator, and a path under the tree root is made
# relative. Returns Verilator's exit code and leaves the first error in amb_unit_error.
# Verilator runs from the tree root on relative paths, because an absolute path would put the
# folder into every $fatal and assertion of the C++. Each generated file is compiled on its own
# (--output-groups 0). make mutants then builds the same C++ in its copy of the tree and takes
# what a mutant leaves unchanged from the compiler cache of make test, so every flag that reaches
# the C++ is the same in both. AMB_FAIL_FAST stops a bench at its first error and a passing run
# never reaches it. OPT_SLOW keeps gcc's default, so that the slow precompiled header is a cache
# entry apart from the fast one. The files of one bench's configurations also share the cache.
# A bench of one configuration that no mutant row runs gains nothing from a file per module and
# class, so it passes --output-groups 1, which Verilator takes over the first, and its per-cycle
# and start-up code then compile as one file each.
amb_unit_build() {
  local dir=$1 top=$2 opt=$3
  shift 3
  local root rc=0
  root=$(cd "$(dirname "${BASH_SOURCE[0]}")/.." && pwd)
  case "$dir" in
    /*) ;;
    *) dir="$(pwd)/$dir" ;;
  esac
  mkdir -p "$dir"
  amb_unit_error=""
  (cd "$root" && verilator --binary --timing --assert --top-module "$top" \
    --output-groups 0 +define+AMB_FAIL_FAST -MAKEFLAGS OPT_FAST="$opt" \
    --build-jobs "${JOBS:-2}" -Mdir "$dir/obj" -o tb "${@#"$root"/}") >"$dir/build.log" 2>&1 || rc=$?
  if [ "$rc" -ne 0 ]; then
    amb_unit_error=$(grep -m1 -E '%Error|error:' "$dir/build.log")
    amb_unit_error=${amb_unit_error:-"exit $rc, see $dir/build.log"}
  fi
  return "$rc"
}
