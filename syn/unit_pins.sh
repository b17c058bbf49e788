#!/usr/bin/env bash
# Port bits of each unit
set -euo pipefail
cd "$(dirname "$0")/.."

export TMPDIR=/tmp
out_dir="${FOL_PINS_OUT:-build/pins}"
mkdir -p "${out_dir}"

units="fol_regs fol_ingress fol_acq fol_sync fol_fade fol_mf fol_spill fol_jobq fol_siso fol_ilv fol_out"

# Count the input and output bits of each unit elaborated as its own top
printf "%-12s %8s %8s %8s\n" unit inputs outputs total
for unit in ${units}; do
  log="${out_dir}/${unit}.log"
  yosys -q -p "read_slang -f rtl/fol.f --top ${unit}; hierarchy -top ${unit}; \
    tee -q -o ${out_dir}/${unit}_in.txt stat i:*; tee -q -o ${out_dir}/${unit}_out.txt stat o:*" \
    >"${log}" 2>&1 || { echo "pins: ${unit} FAIL, see ${log}"; exit 1; }
  inputs=$(awk '/port bits/ {print $1}' "${out_dir}/${unit}_in.txt")
  outputs=$(awk '/port bits/ {print $1}' "${out_dir}/${unit}_out.txt")
  if [ -z "${inputs}" ] || [ -z "${outputs}" ]; then
    echo "pins: ${unit} FAIL, no port count in the Yosys statistics"
    exit 1
  fi
  printf "%-12s %8d %8d %8d\n" "${unit}" "${inputs}" "${outputs}" $((inputs + outputs))
done
