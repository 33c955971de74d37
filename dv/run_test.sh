#!/usr/bin/env bash
# Build and run one test of dv/tests/NAME under Verilator, assertions on, from a random initial
# state (+verilator+rand+reset+2) on the test's fixed seed.
#   dv/tests/NAME/test.f     Verilator arguments: sources, -G parameters, --top-module
#   dv/tests/NAME/prepare    optional: run with the build folder as $1 before the build
#   dv/tests/NAME/plusargs   optional: run-time arguments (one line)
#   dv/tests/NAME/seed       optional: the fixed seed (default 1)
# test.f may name the repository root as $(ORI_ROOT) (e.g. -CFLAGS -I$(ORI_ROOT)/dv/model);
# the C++ build runs make, which expands it from the environment.
# A test passes when the simulation exits 0, prints "TEST PASSED" and prints no "TEST FAILED"
# and no %Error. Writes build/tests/NAME/{build.log,run.log,status,cpu} (cpu: the CPU seconds
# of the build, 0 where the build was another test's, and of the run); prints one line with
# both. ORI_COVERAGE=1 builds with line coverage and the covergroups and writes
# build/tests/NAME/coverage.dat (make coverage).
#
# Build sharing: the simulator is built in build/builds/, keyed by the contents of test.f (and
# the coverage switch), so every test with the same test.f shares one build. A new test that
# only needs another stimulus copies the test.f of the bench's existing tests unchanged and
# selects its test, configuration options and checks by plusargs; a new -G parameter or
# source file makes a new build (several minutes of CPU for a top-level build).
set -uo pipefail
name="$1"
src="dv/tests/${name}"
out="build/tests/${name}"
mkdir -p "${out}"
export ORI_ROOT="${PWD}"
echo FAIL > "${out}/status"
echo "0 0" > "${out}/cpu"
rm -f "${out}/coverage.dat"
if [[ ! -f "${src}/test.f" ]]; then
  echo "FAIL ${name}: no ${src}/test.f"
  exit 1
fi
if [[ -x "${src}/prepare" ]]; then
  if ! "${src}/prepare" "${out}" > "${out}/prepare.log" 2>&1; then
    echo "FAIL ${name}: prepare step failed (${out}/prepare.log)"
    exit 1
  fi
fi
cov_args=()
if [[ "${ORI_COVERAGE:-0}" == 1 ]]; then
  cov_args=(--coverage-line --coverage-user)
fi
# C++ build: the code that runs every cycle at -O1; the code Verilator marks as run once
# (construction, initial values, the first settle; its __Slow files, about half of the code of
# a network or top-level build) at -O0; model functions split at 3,000 statements, since
# compile time grows faster than linearly with function size; the generated files of a split
# build concatenated into 16 (--output-groups), as each compile first reads the precompiled
# header (about 1 CPU-s with GCC, 2 with Clang), and half the files of a network or
# top-level build are small. The compiler is Clang
# (ORI_CXX, default clang++-14; ORI_CXX=g++ builds with GCC): on the largest generated file of
# the edge top-level build it took 22 CPU-s at -O1 and 7.6 at -O0, GCC 57 and 42; everything
# at -O0 was not kept, as the network bench then simulated more than three times slower.
# Figures in the known-issues list (CI time).
# A test.f may name dv/sim/verilator_sim.vlt, which keeps the units that are instantiated many
# times with equal parameters out of inlining (the sensor-hub top-level tests do; figures
# there).
# Never -march=native (GCC 12 miscompiles the generated code with it).
# Verilator's run-time library is compiled once per set of compiler options and copied into
# the other builds (dv/sim/ori_objcache.sh, in build/builds/objcache).
# Tests with the same test.f share one build (they differ in plusargs only); a lock keeps two
# parallel runs from building it twice. make test empties build/builds first and sets
# ORI_REUSE_BUILD=1; a run on its own always rebuilds, so no stale simulator is ever used.
# Clang: C++20 for the coroutines of --timing (GCC takes them in C++17 with -fcoroutines), its
# own precompiled-header option, and no warning for GCC's warning options of Verilator's
# makefile.
cxx="${ORI_CXX:-clang++-14}"
cxx_std="-std=c++17"
cxx_args=()
cxx_make=""
if [[ "${cxx}" == clang* ]]; then
  cxx_std="-std=c++20"
  cxx_args=(-CFLAGS -Wno-unknown-warning-option -CFLAGS -Wno-deprecated)
  cxx_make="CXX=${cxx} LINK=${cxx} CFG_CXXFLAGS_COROUTINES= CFG_CXXFLAGS_PCH_I=-include-pch"
  cxx_make+=" CFG_GCH_IF_CLANG=.gch"
elif [[ "${cxx}" != g++ ]]; then
  cxx_make="CXX=${cxx} LINK=${cxx}"
fi
if ! command -v "${cxx}" > /dev/null; then
  echo "FAIL ${name}: no C++ compiler ${cxx}"
  exit 1
fi
key="$( (cat "${src}/test.f"; echo "coverage=${ORI_COVERAGE:-0} cxx=${cxx}") | md5sum \
  | cut -c1-16)"
obj="build/builds/${key}"
[[ "${ORI_REUSE_BUILD:-0}" == 1 ]] || rm -rf "${obj}"
mkdir -p "${obj}"
TIMEFORMAT='%U %S'
ORI_VERILATOR_INCLUDE="$(verilator --getenv VERILATOR_ROOT)/include"
ORI_VERILATOR_VERSION="$(verilator --version)"
export ORI_VERILATOR_INCLUDE ORI_VERILATOR_VERSION
export ORI_OBJCACHE_DIR="${ORI_ROOT}/build/builds/objcache"
rm -f "${out}/build.time"
(
  flock 9
  if [[ ! -x "${obj}/Vtb" ]]; then
    { time verilator --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style \
      -Werror-USERFATAL --x-assign unique --x-initial unique -j "${VERILATOR_JOBS:-2}" \
      --output-split-cfuncs 3000 --output-groups 16 -CFLAGS "${cxx_std}" "${cxx_args[@]}" \
      -MAKEFLAGS "OPT_FAST=-O1 OPT_SLOW=-O0 OPT_GLOBAL=-O1 OBJCACHE=${ORI_ROOT}/dv/sim/ori_objcache.sh ${cxx_make}" \
      "${cov_args[@]}" \
      -Mdir "${obj}" -o Vtb -f "${src}/test.f" \
      > "${out}/build.log" 2>&1; } 2> "${out}/build.time"
  else
    echo "shared build ${obj}" > "${out}/build.log"
  fi
) 9> "${obj}.lock"
# CPU seconds (user + system, of every process of the build or run).
cpu_of() { awk '{ s = $1 + $2 } END { printf "%.1f", s + 0 }' "$1" 2> /dev/null || echo 0; }
build_cpu=0
[[ -s "${out}/build.time" ]] && build_cpu="$(cpu_of "${out}/build.time")"
if [[ ! -x "${obj}/Vtb" ]]; then
  echo "${build_cpu} 0" > "${out}/cpu"
  echo "FAIL ${name}: build failed (${out}/build.log)"
  exit 1
fi
seed=1
[[ -f "${src}/seed" ]] && seed="$(tr -d '[:space:]' < "${src}/seed")"
plusargs=""
[[ -f "${src}/plusargs" ]] && plusargs="$(cat "${src}/plusargs")"
# shellcheck disable=SC2086
{ time (cd "${out}" && timeout "${TEST_TIMEOUT:-900}" "${ORI_ROOT}/${obj}/Vtb" \
    +verilator+seed+"${seed}" +verilator+rand+reset+2 +verilator+error+limit+100 \
    +verilator+coverage+file+coverage.dat ${plusargs} > run.log 2>&1); } 2> "${out}/run.time"
rc=$?
run_cpu="$(cpu_of "${out}/run.time")"
echo "${build_cpu} ${run_cpu}" > "${out}/cpu"
cpu_txt="$(printf 'build %7.1f s  run %7.1f s CPU' "${build_cpu}" "${run_cpu}")"
if [[ ${rc} -eq 0 ]] && grep -q "TEST PASSED" "${out}/run.log" \
    && ! grep -q -e "TEST FAILED" -e "%Error" "${out}/run.log"; then
  echo PASS > "${out}/status"
  printf 'PASS %-32s %s\n' "${name}" "${cpu_txt}"
  exit 0
fi
printf 'FAIL %-32s %s: exit %s (%s/run.log)\n' "${name}" "${cpu_txt}" "${rc}" "${out}"
exit 1
