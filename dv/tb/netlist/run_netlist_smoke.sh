#!/usr/bin/env bash
# Netlist smoke test of one routed layout partition (make pnr-smoke, architecture "Physical
# design"):
#   dv/tb/netlist/run_netlist_smoke.sh PART RESULTS_DIR OUT_DIR [CORNER...]
# The partition's RTL (top module DESIGN_NAME of syn/pnr/PART/config.mk) runs in Verilator, its
# routed netlist (RESULTS_DIR/6_final.v) in Icarus Verilog on the platform's standard-cell models
# with the routed design's delays (RESULTS_DIR/6_final_<corner>.sdf, written by the sign-off step,
# syn/ori_pnr_signoff.tcl), once per CORNER (default WC BC; the maximum delays of the WC file, the
# minimum delays of the BC file). Icarus Verilog does not evaluate the cells' timing checks
# ($setuphold, $width): a setup or hold violation shows only where it changes a sampled value, and
# the TIMINGCHECK entries of the SDF are left out. Both get the same stimulus and their outputs
# are compared cycle by cycle (dv/tb/netlist/ori_smoke_gen.py, which also generates the bench and
# the stimulus). Clock gates operate: the gate enables are inputs or state like any other and the
# gated clocks run through the netlist's gate cells.
# The settings of the partition's test are in syn/pnr/PART/smoke.sh: SMOKE_CLOCKS (name:period
# in ps, the fastest first), SMOKE_PORTS (name[:clock[:kind]], see ori_smoke_gen.py) and
# SMOKE_CYCLES (cycles of the fastest clock).
# The cell models are read from $FLOW_HOME/platforms/asap7/verilog/stdcell and written to
# OUT_DIR with their time unit and precision changed from 1 ns / 10 ps to 1 ps / 1 ps: the
# SDF's delays are in picoseconds, to the femtosecond, and the annotator reads them in the
# unit of the cell's module (its TIMESCALE entry is not applied: a probe with 58 ps on a
# buffer delayed it by 58 ns). They are never committed.
# ORI_SMOKE_NETLIST=<file> takes that netlist instead of RESULTS_DIR/6_final.v (the check of
# the test itself, make pnr-smoke-plant, gives it a copy with a deliberate bug), and
# ORI_SMOKE_SDF_DIR=<folder> the SDF files 6_final_<corner>.sdf from that folder.
# Passes when every corner's comparison passes. A missing file, tool or setting fails.
set -uo pipefail
part="$1"
results="$2"
out="$3"
shift 3
corners=("$@")
[[ ${#corners[@]} -gt 0 ]] || corners=(WC BC)
netlist="${ORI_SMOKE_NETLIST:-${results}/6_final.v}"
cells="${FLOW_HOME:-}/platforms/asap7/verilog/stdcell"
here="$(cd "$(dirname "$0")" && pwd)"
root="$(cd "${here}/../../.." && pwd)"
fail() {
  echo "pnr-smoke ${part}: FAIL: $*"
  exit 1
}
settings="${root}/syn/pnr/${part}/smoke.sh"
config="${root}/syn/pnr/${part}/config.mk"
[[ -f "${settings}" ]] || fail "no smoke-test settings ${settings}"
[[ -f "${config}" ]] || fail "no partition settings ${config}"
[[ -f "${netlist}" ]] || fail "no netlist ${netlist} (partition not laid out)"
[[ -d "${cells}" ]] || fail "no cell models in ${cells} (FLOW_HOME)"
for t in verilator iverilog vvp python3; do
  command -v "${t}" > /dev/null || fail "missing tool ${t}"
done
SMOKE_CLOCKS=()
SMOKE_PORTS=()
SMOKE_CYCLES=0
# shellcheck source=/dev/null
source "${settings}"
[[ ${#SMOKE_CLOCKS[@]} -gt 0 && ${SMOKE_CYCLES} -gt 0 ]] \
  || fail "${settings}: SMOKE_CLOCKS or SMOKE_CYCLES not set"
top="$(sed -n 's/^export DESIGN_NAME *= *\([A-Za-z0-9_]*\).*/\1/p' "${config}")"
[[ -n "${top}" ]] || fail "${config}: no DESIGN_NAME"
# The top module's parameters (VERILOG_TOP_PARAMS: name value pairs), for the RTL.
params=()
read -ra pv <<< "$(sed -n 's/^export VERILOG_TOP_PARAMS *= *//p' "${config}")"
for ((i = 0; i + 1 < ${#pv[@]}; i += 2)); do params+=("${pv[i]}=${pv[i + 1]}"); done
[[ $((${#pv[@]} % 2)) == 0 ]] || fail "${config}: VERILOG_TOP_PARAMS not in pairs"
mkdir -p "${out}"
out="$(cd "${out}" && pwd)"

# Bench and stimulus
python3 "${here}/ori_smoke_gen.py" gen "${netlist}" "${top}" "${out}" "${SMOKE_CYCLES}" 1 \
  "${SMOKE_CLOCKS[@]}" -- "${SMOKE_PORTS[@]}" -- "${params[@]}" || fail "bench generation"

# RTL in Verilator: rtl/ori_noc.f expanded (nested -f lists followed), as in syn/pnr/block.mk.
# Assertions off: the random stimulus breaks the protocols that the RTL's assertions and
# assumptions check (the netlist has none), and the comparison is what this test checks.
flist() {
  while read -r a b; do
    case "${a}" in
      -f) flist < "${root}/${b}" ;;
      +incdir* | //* | '') ;;
      *) echo "${root}/${a}" ;;
    esac
  done
}
rtl="$(flist < "${root}/rtl/ori_noc.f")"
[[ -n "${rtl}" ]] || fail "rtl/ori_noc.f gave no sources"
extra="$(ls "${root}"/syn/pnr/*.sv 2> /dev/null)"
# shellcheck disable=SC2086
if ! verilator --binary --timing --no-assert -Wno-fatal -Wno-lint -Wno-style -Werror-USERFATAL \
  --x-assign unique --x-initial unique -j 2 -CFLAGS "-std=c++17" \
  -DORI_TRACE='"trace_rtl.txt"' -I"${root}/rtl/include" -Mdir "${out}/obj_rtl" -o Vsmoke \
  --top-module ori_smoke_tb ${rtl} ${extra} "${out}/ori_smoke_tb.sv" \
  > "${out}/build_rtl.log" 2>&1; then
  tail -20 "${out}/build_rtl.log"
  fail "RTL build failed (${out}/build_rtl.log)"
fi
(cd "${out}" && ./obj_rtl/Vsmoke +verilator+rand+reset+2 +verilator+seed+1 > run_rtl.log 2>&1) \
  || fail "RTL run failed (${out}/run_rtl.log)"
grep -q 'end of stimulus' "${out}/run_rtl.log" || fail "RTL run did not end (${out}/run_rtl.log)"

# Cell models at 1 ps precision, the flow's macro models for the macros the netlist uses.
sed 's|^`timescale 1ns/10ps|`timescale 1ps/1ps|' "${cells}"/asap7sc7p5t_*.v "${cells}/empty.v" \
  > "${out}/cells.v" || fail "cell models"
macros=()
for m in $(grep -o '^ *fake[a-z]*_[0-9x]* ' "${netlist}" | sort -u); do
  f="${FLOW_HOME}/platforms/asap7/verilog/${m}.v"
  [[ -f "${f}" ]] || fail "no simulation model of macro ${m}"
  macros+=("${f}")
done

status=0
for c in "${corners[@]}"; do
  sdf="${ORI_SMOKE_SDF_DIR:-${results}}/6_final_${c}.sdf"
  [[ -f "${sdf}" ]] || fail "no SDF ${sdf} (sign-off step not run)"
  # Copies with plain instance names for the simulator's SDF annotator (ori_smoke_names.py).
  python3 "${here}/ori_smoke_names.py" "${netlist}" "${sdf}" "${out}/netlist_${c}.v" \
    "${out}/delays_${c}.sdf" || fail "netlist and SDF copies at ${c}"
  # The SDF gives each delay as min::max of the corner: max at WC, min at BC.
  case "${c}" in
    WC) mtm=max ;;
    BC) mtm=min ;;
    *) fail "unknown corner ${c}" ;;
  esac
  if ! iverilog -g2012 -gspecify -ginterconnect -T "${mtm}" -o "${out}/gl_${c}.vvp" \
    -s ori_smoke_tb -DORI_SDF="\"delays_${c}.sdf\"" -DORI_TRACE="\"trace_gl_${c}.txt\"" \
    "${out}/cells.v" "${macros[@]}" "${out}/netlist_${c}.v" "${out}/ori_smoke_tb.sv" \
    > "${out}/build_gl_${c}.log" 2>&1; then
    tail -20 "${out}/build_gl_${c}.log"
    fail "netlist build failed (${out}/build_gl_${c}.log)"
  fi
  (cd "${out}" && vvp -n "gl_${c}.vvp" > "run_gl_${c}.log" 2>&1) \
    || fail "netlist run failed at ${c} (${out}/run_gl_${c}.log)"
  grep -q 'end of stimulus' "${out}/run_gl_${c}.log" \
    || fail "netlist run did not end at ${c} (${out}/run_gl_${c}.log)"
  # SDF annotation: any message of the annotator fails the run.
  if grep -qi 'error\|warning' "${out}/run_gl_${c}.log"; then
    grep -i 'error\|warning' "${out}/run_gl_${c}.log" | head -5
    fail "SDF annotation at ${c} (${out}/run_gl_${c}.log)"
  fi
  if python3 "${here}/ori_smoke_gen.py" compare "${out}/trace_rtl.txt" \
    "${out}/trace_gl_${c}.txt" | tee "${out}/compare_${c}.txt"; then
    echo "pnr-smoke ${part} ${c}: PASS"
  else
    echo "pnr-smoke ${part} ${c}: FAIL (${out}/compare_${c}.txt)"
    status=1
  fi
done
exit ${status}
