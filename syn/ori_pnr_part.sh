#!/usr/bin/env bash
# Layout of one partition of the sensor hub through a result cache (make pnr-part-<p>,
# syn/pnr.mk):
#   syn/ori_pnr_part.sh key   PART             print the partition's key
#   syn/ori_pnr_part.sh entry PART CACHE       print the partition's cache entry folder
#   syn/ori_pnr_part.sh run   PART CACHE CORES TARGET LINK
# The key is a SHA-256 over the partition's sources and settings (every file the flow reads
# from the repository: the RTL of rtl/, which rtl/ori_noc.f lists whole, syn/pnr/block.mk,
# the partition wrappers syn/pnr/*.sv, syn/pnr/PART/config.mk and its SDC, syn/macros.mk) and
# the flow's version (the OpenROAD and Yosys version lines and the flow's Makefile, scripts
# and ASAP7 platform settings). The entry CACHE/PART-<key> holds a snapshot of those sources
# (dated 2000-01-01, so that the flow's own make rules never find them newer than its
# results) and is the flow's WORK_HOME: a run whose entry is complete does nothing, one that
# stopped resumes at its first missing step result (the flow's step targets), and a changed
# source gives a new entry. run takes the flow to TARGET (finish: the routed layout and its
# final report; 5_1_grt: through global routing only), then, after finish, the sign-off step
# (syn/ori_pnr_signoff.tcl, rerun when that script changes), and points LINK (a symbolic
# link, build/pnr/PART) at the entry. Any failure exits 1.
set -uo pipefail
here="$(cd "$(dirname "$0")" && pwd)"
root="$(cd "${here}/.." && pwd)"
cmd="$1"
part="$2"
fail() {
  echo "pnr ${part}: $*"
  exit 1
}
[[ -f "${root}/syn/pnr/${part}/config.mk" ]] || fail "no syn/pnr/${part}/config.mk"
[[ -n "${FLOW_HOME:-}" && -f "${FLOW_HOME}/Makefile" ]] || fail "FLOW_HOME does not hold the flow"

# The repository files of the partition, relative to the repository root.
sources() {
  (cd "${root}" && {
    find rtl -type f
    ls syn/pnr/block.mk syn/macros.mk syn/pnr/*.sv 2> /dev/null
    find "syn/pnr/${part}" -type f ! -name smoke.sh
  } | LC_ALL=C sort)
}

flow_version() {
  openroad -version 2>&1 | head -1
  yosys -V 2>&1 | head -1
  (cd "${FLOW_HOME}" && find Makefile scripts platforms/asap7/config.mk -type f | LC_ALL=C sort \
    | xargs sha256sum)
}

key() {
  local files
  files="$(sources)" || fail "source list"
  [[ -n "${files}" ]] || fail "no sources"
  {
    (cd "${root}" && xargs sha256sum <<< "${files}") || fail "source hash"
    flow_version
  } | sha256sum | cut -c1-16
}

case "${cmd}" in
  key)
    key
    exit 0
    ;;
  entry)
    echo "$3/${part}-$(key)"
    exit 0
    ;;
  run) ;;
  *) fail "unknown command ${cmd}" ;;
esac

cache="$3"
cores="$4"
target="$5"
link="$6"
k="$(key)"
entry="${cache}/${part}-${k}"
mkdir -p "${entry}" || fail "cannot create ${entry}"
exec 9> "${entry}/.lock"
flock -n 9 || fail "entry ${entry} is in use by another run"
if [[ ! -f "${entry}/src.done" ]]; then
  rm -rf "${entry}/src"
  mkdir -p "${entry}/src"
  (cd "${root}" && sources | while read -r f; do
    mkdir -p "${entry}/src/$(dirname "${f}")" && cp "${f}" "${entry}/src/${f}" || exit 1
  done) || fail "snapshot of the sources"
  find "${entry}/src" -exec touch -h -d 2000-01-01 {} + || fail "snapshot dates"
  sources > "${entry}/sources.txt"
  touch "${entry}/src.done"
fi
mkdir -p "$(dirname "${link}")"
ln -sfn "${entry}" "${link}" || fail "link ${link}"
nick="ori_noc_hub_${part}"
results="${entry}/results/asap7/${nick}/base"
reports="${entry}/reports/asap7/${nick}/base"
logs="${entry}/logs/asap7/${nick}/base"
flow=(make --no-print-directory -f "${FLOW_HOME}/Makefile"
  "DESIGN_CONFIG=${entry}/src/syn/pnr/${part}/config.mk" "WORK_HOME=${entry}"
  "NUM_CORES=${cores}")
done_mark="${entry}/${target}.done"
if [[ -f "${done_mark}" ]]; then
  echo "pnr ${part}: ${target} reused from ${entry} (sources and settings unchanged)"
else
  echo "pnr ${part}: flow to ${target} in ${entry} (log: ${entry}/flow_${target}.log)"
  if ! TMPDIR=/tmp "${flow[@]}" "${target}" > "${entry}/flow_${target}.log" 2>&1; then
    tail -20 "${entry}/flow_${target}.log"
    fail "flow failed (${entry}/flow_${target}.log)"
  fi
  touch "${done_mark}"
fi
[[ "${target}" == finish ]] || exit 0

# Sign-off: rerun when its script has changed since the report was written.
stamp="$(sha256sum "${root}/syn/ori_pnr_signoff.tcl" | cut -c1-16)"
old="$(cat "${entry}/signoff.key" 2> /dev/null)"
if [[ -f "${reports}/ori_signoff.txt" && "${old}" == "${stamp}" ]] \
  && grep -q '^end of report' "${reports}/ori_signoff.txt"; then
  echo "pnr ${part}: sign-off reused"
  exit 0
fi
rm -f "${reports}/ori_signoff.txt" "${entry}/signoff.key"
echo "pnr ${part}: sign-off timing at WC and BC, SDF"
if ! ORI_REPORT="${reports}/ori_signoff.txt" TMPDIR=/tmp /usr/bin/time \
  -f "Elapsed time: %E[h:]min:sec. CPU time: user %U sys %S (%P). Peak memory: %MKB." \
  -o "${logs}/ori_signoff_time.log" "${flow[@]}" run \
  "RUN_SCRIPT=${root}/syn/ori_pnr_signoff.tcl" RUN_LOG_NAME_STEM=ori_signoff \
  > "${entry}/signoff.log" 2>&1; then
  tail -20 "${entry}/signoff.log"
  fail "sign-off failed (${entry}/signoff.log)"
fi
grep -q '^end of report' "${reports}/ori_signoff.txt" || fail "sign-off report incomplete"
echo "${stamp}" > "${entry}/signoff.key"
[[ -f "${results}/6_final.v" ]] || fail "no final netlist ${results}/6_final.v"
