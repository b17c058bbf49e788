#!/usr/bin/env bash
# Generic Yosys synthesis of one build
set -euo pipefail
cd "$(dirname "$0")/.."

export TMPDIR=/tmp
build="${1:-lean}"
out_dir="$(pwd)/build/yosys_synth"
mkdir -p "${out_dir}"

case "${build}" in
  default)
    file_list=rtl/fol.f
    params=""
    ;;
  lean)
    file_list=rtl/fol_lean.f
    params="-G FADE_EN=0 -G MAXSTAR_EN=0"
    ;;
  *)
    echo "yosys-synth: FAIL, unknown build ${build}"
    exit 1
    ;;
esac

# Check the tools and the macro views
FLOW_HOME="${FLOW_HOME:-/opt/orfs/flow}"
if [ -z "${FLOW_HOME:-}" ] || [ ! -d "${FLOW_HOME}/platforms/asap7/lib/NLDM" ]; then
  echo "yosys-synth: FAIL, FLOW_HOME does not point to OpenROAD-flow-scripts with ASAP7"
  exit 1
fi
command -v yosys >/dev/null 2>&1 || { echo "yosys-synth: FAIL, yosys not found"; exit 1; }

# Read the RAM macros as black boxes, as the ASAP7 flow does
macro_libs=""
for lib in "${FLOW_HOME}"/platforms/asap7/lib/NLDM/fake*.lib; do
  macro_libs+="read_liberty -lib ${lib}; "
done

log="${out_dir}/${build}.log"
echo "yosys-synth: ${build} build, log in build/yosys_synth/${build}.log"
start=$(date +%s)
if ! yosys -q -l "${log}" -p "${macro_libs} \
  read_slang -D FOL_ASAP7_MACROS -D SYNTHESIS -f ${file_list} --top fol_top ${params}; \
  hierarchy -check -top fol_top; \
  synth -top fol_top -flatten -noabc -nofsm; \
  check -assert; \
  select -assert-none t:\$_DLATCH_* t:\$_DLATCHSR_* t:\$_SR_* t:\$dlatch t:\$adlatch; \
  tee -o ${out_dir}/${build}_stat.txt stat"; then
  echo "yosys-synth: ${build} build FAIL, see build/yosys_synth/${build}.log"
  exit 1
fi

# Print the cell count
cells=$(grep -E "^ +[0-9]+ +cells$|Number of cells" "${out_dir}/${build}_stat.txt" | tail -1 | grep -oE "[0-9]+" | head -1)
if [ -z "${cells}" ]; then
  echo "yosys-synth: ${build} build FAIL, no cell count in the statistics"
  exit 1
fi
echo "yosys-synth: ${build} build PASS, ${cells} cells, no latch, loop or undriven net, $(( $(date +%s) - start )) s"
