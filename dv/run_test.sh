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
# and no %Error. Writes build/tests/NAME/{build.log,run.log,status}; the simulator is built in
# build/builds/, shared by the tests whose test.f is the same.
set -uo pipefail
name="$1"
src="dv/tests/${name}"
out="build/tests/${name}"
mkdir -p "${out}"
export ORI_ROOT="${PWD}"
echo FAIL > "${out}/status"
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
# C++ build: the code that runs every cycle at -O1; the code Verilator marks as run once
# (construction, initial values, the first settle; its __Slow files, about 40 % of the code of
# a network build) at -O0, which compiles in about half the time; model functions split at
# 3,000 statements, since compile time grows faster than linearly with function size.
# Never -march=native (GCC 12 miscompiles the generated code with it).
# Tests with the same test.f share one build (they differ in plusargs only); a lock keeps two
# parallel runs from building it twice. make test empties build/builds first and sets
# ORI_REUSE_BUILD=1; a run on its own always rebuilds, so no stale simulator is ever used.
key="$(md5sum < "${src}/test.f" | cut -c1-16)"
obj="build/builds/${key}"
[[ "${ORI_REUSE_BUILD:-0}" == 1 ]] || rm -rf "${obj}"
mkdir -p "${obj}"
(
  flock 9
  if [[ ! -x "${obj}/Vtb" ]]; then
    verilator --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style \
      -Werror-USERFATAL --x-assign unique --x-initial unique -j "${VERILATOR_JOBS:-2}" \
      --output-split-cfuncs 3000 -CFLAGS "-std=c++17" \
      -MAKEFLAGS "OPT_FAST=-O1 OPT_SLOW=-O0 OPT_GLOBAL=-O1" \
      -Mdir "${obj}" -o Vtb -f "${src}/test.f"
  fi
) 9> "${obj}.lock" > "${out}/build.log" 2>&1
if [[ ! -x "${obj}/Vtb" ]]; then
  echo "FAIL ${name}: build failed (${out}/build.log)"
  exit 1
fi
seed=1
[[ -f "${src}/seed" ]] && seed="$(tr -d '[:space:]' < "${src}/seed")"
plusargs=""
[[ -f "${src}/plusargs" ]] && plusargs="$(cat "${src}/plusargs")"
# shellcheck disable=SC2086
(cd "${out}" && timeout "${TEST_TIMEOUT:-900}" "${ORI_ROOT}/${obj}/Vtb" \
    +verilator+seed+"${seed}" +verilator+rand+reset+2 +verilator+error+limit+100 \
    ${plusargs}) > "${out}/run.log" 2>&1
rc=$?
if [[ ${rc} -eq 0 ]] && grep -q "TEST PASSED" "${out}/run.log" \
    && ! grep -q -e "TEST FAILED" -e "%Error" "${out}/run.log"; then
  echo PASS > "${out}/status"
  echo "PASS ${name}"
  exit 0
fi
echo "FAIL ${name}: exit ${rc} (${out}/run.log)"
exit 1
