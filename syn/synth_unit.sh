#!/usr/bin/env bash
# ASAP7 synthesis of one unit as its own top
set -euo pipefail
cd "$(dirname "$0")/.."

unit="${1:?usage: synth_unit.sh <unit> [default|lean]}"
build="${2:-default}"
src="${FOL_SRC:-$(pwd)}"
out_dir="${FOL_UNIT_OUT:-$(pwd)/build/synth_unit}/${unit}_${build}"
work_home="${out_dir}/orfs"

export TMPDIR=/tmp
if [ -z "${TERM:-}" ] || [ "${TERM}" = "dumb" ]; then
  export TERM=xterm
fi

# Check the tools
if [ -z "${FLOW_HOME:-}" ] || [ ! -f "${FLOW_HOME}/Makefile" ]; then
  echo "synth-unit: FAIL, FLOW_HOME does not point to OpenROAD-flow-scripts"
  exit 1
fi
for tool in yosys openroad; do
  command -v "${tool}" >/dev/null 2>&1 || { echo "synth-unit: FAIL, ${tool} not found"; exit 1; }
done

# Pass the lean parameters only to units that have them
params=""
if [ "${build}" = "lean" ]; then
  case "${unit}" in
    fol_regs) params="FADE_EN 0 MAXSTAR_EN 0" ;;
    fol_siso) params="MAXSTAR_EN 0" ;;
  esac
fi

# Point the constraints at the unit
rm -rf "${out_dir}"
mkdir -p "${out_dir}"
sed "s/^current_design .*/current_design ${unit}/" syn/constraint.sdc >"${out_dir}/constraint.sdc"

orfs() {
  make -f "${FLOW_HOME}/Makefile" DESIGN_CONFIG="$(pwd)/syn/config.mk" \
    FOL_SRC="${src}" FOL_BUILD="${build}" DESIGN_NAME="${unit}" \
    DESIGN_NICKNAME="${unit}_${build}" VERILOG_TOP_PARAMS="${params}" \
    SDC_FILE="${out_dir}/constraint.sdc" WORK_HOME="${work_home}" "$@"
}

# Synthesize with the stock flow
echo "synth-unit: ${unit}, ${build} build, stock ASAP7 synthesis (${out_dir}/orfs.log)"
if ! orfs synth >"${out_dir}/orfs.log" 2>&1; then
  echo "synth-unit: ${unit} ${build} FAIL, synthesis stopped"
  exit 1
fi

# Sum the area and time the unit
echo "synth-unit: ${unit}, ${build} build, area and worst setup slack"
FOL_UNIT_REPORT="${out_dir}/area.txt" orfs run RUN_SCRIPT="$(pwd)/syn/synth_unit_report.tcl" \
  RUN_LOG_NAME_STEM=unit_report >"${out_dir}/report.log" 2>&1 || true
if [ ! -s "${out_dir}/area.txt" ]; then
  echo "synth-unit: ${unit} ${build} FAIL, report did not finish, see ${out_dir}/report.log"
  exit 1
fi
cat "${out_dir}/area.txt"
