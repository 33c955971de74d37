#!/usr/bin/env bash
# Compiler prefix of the Verilator builds (OBJCACHE, which Verilator's generated makefile puts
# before every compile command; set by dv/run_test.sh). A compile of Verilator's own run-time
# library (a verilated*.cpp of $ORI_VERILATOR_INCLUDE, the same in every build, about 20 CPU-s
# per build) runs once per distinct command line and Verilator version, and its object is
# copied into the later builds; every other compile runs as given.
set -euo pipefail
src="${!#}"
obj=""
prev=""
for a in "$@"; do
  [[ "${prev}" == -o ]] && obj="${a}"
  prev="${a}"
done
if [[ -z "${ORI_OBJCACHE_DIR:-}" || -z "${ORI_VERILATOR_INCLUDE:-}" || -z "${obj}" \
    || "$(dirname "${src}")" != "${ORI_VERILATOR_INCLUDE}" \
    || "$(basename "${src}")" != verilated*.cpp ]]; then
  exec "$@"
fi
key="$(printf '%s\n' "${ORI_VERILATOR_VERSION:-}" "$@" | md5sum | cut -c1-16)"
entry="${ORI_OBJCACHE_DIR}/${key}"
dep="${obj%.o}.d"
mkdir -p "${ORI_OBJCACHE_DIR}"
exec 9> "${entry}.lock"
flock 9
if [[ ! -f "${entry}/done" ]]; then
  "$@"
  rm -rf "${entry}"
  mkdir -p "${entry}"
  cp "${obj}" "${entry}/obj.o"
  [[ ! -f "${dep}" ]] || cp "${dep}" "${entry}/obj.d"
  touch "${entry}/done"
else
  cp "${entry}/obj.o" "${obj}"
  [[ ! -f "${entry}/obj.d" ]] || cp "${entry}/obj.d" "${dep}"
fi
