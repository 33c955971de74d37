#!/usr/bin/env bash
# Torus saturation target (architecture, "Torus with dateline VCs"): accepted load before three
# times zero-load at least 1.5 times the mesh's, from the RESULT lines of the two network-bench
# runs of make test: network_perf_edge (the mesh) and network_perf_torus. Usage:
#   ori_net_perf_ratio.sh BUILD_DIR
# Prints a RESULT line; exits 0 when the target is met and 2 when it is measured and missed; a
# missing run log or RESULT line, an unparsed figure or a mesh figure of zero exits 1.
set -uo pipefail
build="${1:-build}"
mesh_log="${build}/tests/network_perf_edge/run.log"
torus_log="${build}/tests/network_perf_torus/run.log"
for f in "${mesh_log}" "${torus_log}"; do
  [[ -f "${f}" ]] || { echo "perf ratio: missing ${f}"; exit 1; }
done
mesh=$(awk '$1 == "RESULT" && $2 == "saturation_throughput" { print $3 }' "${mesh_log}")
torus=$(awk '$1 == "RESULT" && $2 == "torus_saturation_throughput" { print $3 }' "${torus_log}")
num='^[0-9]+(\.[0-9]+)?$'
if [[ ! "${mesh}" =~ ${num} || ! "${torus}" =~ ${num} ]]; then
  echo "perf ratio: saturation RESULT line missing or unparsed (mesh '${mesh}', torus '${torus}')"
  exit 1
fi
awk -v m="${mesh}" -v t="${torus}" 'BEGIN {
  if (m <= 0) { print "perf ratio: mesh saturation throughput is zero"; exit 1 }
  r = t / m
  printf "RESULT torus_saturation_ratio %.2f (torus %s / mesh %s flits/node/cycle) target >= 1.5 %s\n", \
    r, t, m, (r >= 1.5 ? "met" : "NOT MET")
  exit (r >= 1.5) ? 0 : 2
}'
