"""Reset of a laid-out unit's netlist in Icarus, from X."""

import argparse
import json
import os
import re
import sys
from pathlib import Path

from cocotb_tools.runner import get_results, get_runner

ROOT = Path(__file__).resolve().parents[2]
MACRO_MODELS = ROOT / "dv" / "tests" / "ram" / "fol_tb_macros.sv"
PORT_RE = re.compile(r"^\s*(input|output)\s+(?:\[(\d+):(\d+)\]\s+)?(\w+)\s*;", re.M)


def netlist_ports(netlist, unit):
    """Read the port directions and widths from the top module of the netlist."""
    text = netlist.read_text()
    start = text.find(f"module {unit}")
    if start < 0:
        sys.exit(f"gate: FAIL, module {unit} not found in {netlist}")
    body = text[start : text.find("endmodule", start)]
    ports = {"input": {}, "output": {}}
    for direction, msb, lsb, name in PORT_RE.findall(body):
        width = abs(int(msb) - int(lsb)) + 1 if msb else 1
        ports[direction][name] = width
    if not ports["output"] or "i_clk" not in ports["input"] or "i_rst_n" not in ports["input"]:
        sys.exit(f"gate: FAIL, no outputs, i_clk or i_rst_n found in {netlist}")
    return ports


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--unit", required=True)
    parser.add_argument("--netlist", type=Path)
    parser.add_argument("--build", type=Path, default=ROOT / "build" / "gate")
    args = parser.parse_args()

    netlist = args.netlist or (
        ROOT / "build" / "pnr" / args.unit / "results" / "asap7" / f"pnr_{args.unit}" / "base"
        / "6_final.v"
    )
    if not netlist.is_file():
        sys.exit(f"gate: FAIL, no netlist {netlist}, run make pnr UNIT={args.unit} first")
    flow_home = os.environ.get("FLOW_HOME", "")
    cell_dir = Path(flow_home) / "platforms" / "asap7" / "verilog" / "stdcell"
    cell_models = sorted(cell_dir.glob("asap7sc7p5t_*_RVT_TT_*.v"))
    if not flow_home or not cell_models:
        sys.exit("gate: FAIL, no ASAP7 cell models under $FLOW_HOME/platforms/asap7")

    # Record the ports for the test
    build_dir = (args.build / args.unit).resolve()
    build_dir.mkdir(parents=True, exist_ok=True)
    ports = netlist_ports(netlist, args.unit)
    ports_file = build_dir / "ports.json"
    ports_file.write_text(json.dumps(ports, indent=1))
    print(f"gate: {args.unit}, {len(ports['input'])} inputs and {len(ports['output'])} outputs "
          f"in {netlist}", flush=True)

    # Build the netlist with the cell and macro models
    runner = get_runner("icarus")
    sources = [netlist, *cell_models, cell_dir / "empty.v", MACRO_MODELS]
    print(f"gate: {args.unit}, building in {build_dir}", flush=True)
    runner.build(
        sources=[str(source) for source in sources],
        hdl_toplevel=args.unit,
        build_dir=str(build_dir),
        build_args=["-g2012"],
        timescale=("1ns", "1ps"),
    )

    # Run the reset test
    results = runner.test(
        results_xml=str(build_dir / "results.xml"),
        test_module="gate_reset",
        hdl_toplevel=args.unit,
        build_dir=str(build_dir),
        test_dir=str(Path(__file__).resolve().parent),
        extra_env={"FOL_GATE_PORTS": str(ports_file)},
    )
    total, failed = get_results(results)
    if total == 0 or failed:
        print(f"gate: {args.unit} FAIL")
        sys.exit(1)
    print(f"gate: {args.unit} PASS")


if __name__ == "__main__":
    main()
