#!/usr/bin/env bash
# Smoke test of the routed netlist of the layout partition router_node (make pnr-smoke):
#   dv/tb/netlist/run_netlist_smoke.sh WORK_DIR NETLIST
# Copies NETLIST (the flow's final netlist, top module ori_pnr_router_node) into
# WORK_DIR/netlist_smoke with the top module renamed ori_pnr_router_node_gl, builds it with
# the ASAP7 platform's standard-cell models ($FLOW_HOME/platforms/asap7/verilog/stdcell, read
# where they are), the RTL of the partition and the bench tb_netlist_router_node under
# Verilator, and runs it from a random initial state. The C++ is compiled at -O0: the run is
# a few thousand cycles, and the build of the flattened netlist dominates. Passes when the run exits 0, prints
# TEST PASSED and no TEST FAILED or %Error. A missing file or tool fails.
set -uo pipefail
work="$1"
netlist="$2"
out="${work}/netlist_smoke"
cells="${FLOW_HOME:-}/platforms/asap7/verilog/stdcell"
fail() {
  echo "pnr-smoke: FAIL: $*"
  exit 1
}
[[ -f "${netlist}" ]] || fail "no netlist ${netlist} (router_node not laid out)"
[[ -d "${cells}" ]] || fail "no cell models in ${cells} (FLOW_HOME)"
command -v verilator > /dev/null || fail "verilator not found"
mkdir -p "${out}"
# Rename the top module: exactly one module line may match.
count="$(grep -c '^module ori_pnr_router_node(' "${netlist}")"
[[ "${count}" == 1 ]] || fail "${netlist}: ${count} top module lines, expected 1"
sed 's/^module ori_pnr_router_node(/module ori_pnr_router_node_gl(/' "${netlist}" \
  > "${out}/router_node_gl.v" || fail "netlist copy"
# RTL sources of the partition: rtl/ori_noc.f expanded (nested -f lists followed).
flist() {
  while read -r a b; do
    case "${a}" in
      -f) flist < "${b}" ;;
      +incdir* | //* | '') ;;
      *) echo "${a}" ;;
    esac
  done
}
rtl="$(flist < rtl/ori_noc.f)"
[[ -n "${rtl}" ]] || fail "rtl/ori_noc.f gave no sources"
# shellcheck disable=SC2086
if ! verilator --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style \
  -Werror-USERFATAL --x-assign unique --x-initial unique -j 2 -CFLAGS "-std=c++17" \
  --output-split-cfuncs 3000 -MAKEFLAGS "OPT_FAST=-O0 OPT_SLOW=-O0 OPT_GLOBAL=-O0" \
  -Irtl/include -Mdir "${out}/obj" -o Vtb --top-module tb_netlist_router_node \
  ${rtl} syn/pnr/ori_pnr_router_node.sv dv/common/ori_tb_flit_pkg.sv \
  "${cells}"/*.v "${out}/router_node_gl.v" dv/tb/netlist/tb_netlist_router_node.sv \
  > "${out}/build.log" 2>&1; then
  tail -20 "${out}/build.log"
  fail "build failed (${out}/build.log)"
fi
"${out}/obj/Vtb" +verilator+rand+reset+2 +verilator+seed+1 > "${out}/run.log" 2>&1
rc=$?
tail -3 "${out}/run.log"
if [[ ${rc} -ne 0 ]] || ! grep -q '^TEST PASSED' "${out}/run.log" \
  || grep -q 'TEST FAILED\|%Error' "${out}/run.log"; then
  fail "run failed (${out}/run.log)"
fi
echo "pnr-smoke: PASS (${out}/run.log)"
