#!/usr/bin/env bash
# ASAP7 synthesis and timing of both builds
set -euo pipefail
cd "$(dirname "$0")/.."

export TMPDIR=/tmp
if [ -z "${TERM:-}" ] || [ "${TERM}" = "dumb" ]; then
  export TERM=xterm
fi

out_dir="$(pwd)/build/synth"
work_home="${out_dir}/orfs"
builds="${FOL_BUILDS:-default lean}"
mkdir -p "${out_dir}"

# Check the tools
if [ -z "${FLOW_HOME:-}" ] || [ ! -f "${FLOW_HOME}/Makefile" ]; then
  echo "synth: FAIL, FLOW_HOME does not point to OpenROAD-flow-scripts"
  exit 1
fi
for tool in yosys openroad python3; do
  command -v "${tool}" >/dev/null 2>&1 || { echo "synth: FAIL, ${tool} not found"; exit 1; }
done

orfs() {
  make -f "${FLOW_HOME}/Makefile" DESIGN_CONFIG="$(pwd)/syn/config.mk" \
    FOL_SRC="$(pwd)" FOL_BUILD="$1" WORK_HOME="${work_home}" "${@:2}"
}

run_build() {
  local build="$1"
  local verdict="${out_dir}/verdict_${build}.txt"
  echo "FAIL, did not finish" >"${verdict}"

  # Synthesize with the stock flow
  echo "synth: ${build} build, stock ASAP7 synthesis (build/synth/orfs_${build}.log)"
  rm -rf "${work_home}"/{results,logs,reports,objects}/asap7/"fol_${build}"
  if ! orfs "${build}" synth >"${out_dir}/orfs_${build}.log" 2>&1; then
    echo "FAIL, synthesis stopped, see build/synth/orfs_${build}.log" >"${verdict}"
    return
  fi

  # Report area and setup paths by unit
  echo "synth: ${build} build, area and timing by unit (build/synth/report_${build}.log)"
  rm -f "${out_dir}"/{area,timing,paths}_"${build}".txt
  FOL_REPORT_DIR="${out_dir}" orfs "${build}" run RUN_SCRIPT="$(pwd)/syn/synth_report.tcl" \
    RUN_LOG_NAME_STEM=fol_report >"${out_dir}/report_${build}.log" 2>&1 || true
  if ! grep -q "synth-report: written to" "${out_dir}/report_${build}.log" ||
    [ ! -s "${out_dir}/timing_${build}.txt" ] || [ ! -s "${out_dir}/area_${build}.txt" ]; then
    echo "FAIL, report did not finish, see build/synth/report_${build}.log" >"${verdict}"
    return
  fi
  local reports="${work_home}/reports/asap7/fol_${build}/base"
  cp "${reports}/synth_stat.txt" "${out_dir}/stat_${build}.txt"
  cp "${reports}/synth_check.txt" "${out_dir}/check_${build}.txt"

  # Fail on what the flow only warns about
  local problems=""
  if grep -qE "Found and reported [1-9]" "${out_dir}/check_${build}.txt"; then
    problems+=", netlist check problems in build/synth/check_${build}.txt"
  fi
  if grep -qE "D[HL]Lx[0-9]+_ASAP7" "${out_dir}/stat_${build}.txt"; then
    problems+=", latches in build/synth/stat_${build}.txt"
  fi
  if ! grep -q "^setup: PASS" "${out_dir}/timing_${build}.txt"; then
    problems+=", setup misses 320 MHz, see build/synth/timing_${build}.txt"
  fi
  if [ -z "${problems}" ]; then
    echo "PASS" >"${verdict}"
  else
    echo "FAIL${problems}" >"${verdict}"
  fi
}

# Run the builds side by side, each Yosys run takes one core
for build in ${builds}; do
  run_build "${build}" &
done
wait

status=0
for build in ${builds}; do
  echo
  echo "synth: ${build} build"
  if [ -s "${out_dir}/area_${build}.txt" ]; then
    cat "${out_dir}/area_${build}.txt"
    grep -E "^[^ ].*worst slack|^setup:" "${out_dir}/timing_${build}.txt"
  fi
  echo "synth: ${build} build $(cat "${out_dir}/verdict_${build}.txt")"
  grep -q "^PASS" "${out_dir}/verdict_${build}.txt" || status=1
done

echo
if [ "${status}" -eq 0 ]; then
  echo "synth: PASS"
else
  echo "synth: FAIL"
fi
exit "${status}"
