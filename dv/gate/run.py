import argparse
import os
import re
import sys
from pathlib import Path

from cocotb_tools.runner import get_results, get_runner

ROOT = Path(__file__).resolve().parents[2]

# Testbench top and test of each synthesized wrapper
BUILDS = {"gr_lint_payload": ("tb_gate_payload", "payload_job"),
          "gr_lint_gateway": ("tb_gate_gateway", "gateway_job")}


def library_files(netlist):
    """Cell and SRAM models of the PDK that the netlist needs."""
    libs = Path(os.environ["PDK_ROOT"]) / "ihp-sg13g2" / "libs.ref"
    cells = libs / "sg13g2_stdcell" / "verilog"
    sram = libs / "sg13g2_sram" / "verilog"
    macros = sorted(set(re.findall(r"^\s*(RM_IHPSG13_\w+)\s", netlist.read_text(), re.M)))
    files = [cells / "sg13g2_stdcell.v", cells / "sg13g2_udp.v",
             *(sram / f"{macro}.v" for macro in macros)]
    if any("_1P_" in macro for macro in macros):
        files.append(sram / "RM_IHPSG13_1P_core_behavioral_bm_bist.v")
    if any("_2P_" in macro for macro in macros):
        files.append(sram / "RM_IHPSG13_2P_core_behavioral_bm_bist_ideal.v")
    missing = [str(path) for path in files if not path.is_file()]
    assert not missing, f"no model for {', '.join(missing)}"
    return files, macros


def main():
    parser = argparse.ArgumentParser(description="Run the gate-level test of a netlist in Icarus.")
    parser.add_argument("top", choices=sorted(BUILDS))
    parser.add_argument("windows", type=int)
    parser.add_argument("netlist", type=Path)
    args = parser.parse_args()

    toplevel, testcase = BUILDS[args.top]
    netlist = args.netlist.resolve()
    files, macros = library_files(netlist)
    print(f"{netlist.name}: SRAM macros {', '.join(macros) or 'none'}")
    build_dir = Path(os.environ.get("GR_BUILD_DIR", ROOT / "build")) / "gate" / \
        f"{args.top}_w{args.windows}"
    sys.path[:0] = [str(ROOT / "dv" / "gate"), str(ROOT / "dv" / "top")]

    runner = get_runner("icarus")
    runner.build(sources=[netlist, *files, ROOT / "dv" / "gate" / f"{toplevel}.sv"],
                 hdl_toplevel=toplevel, build_args=["-gno-specify"], build_dir=build_dir,
                 timescale=("1ns", "1ps"))
    results = runner.test(test_module="gate_checks", hdl_toplevel=toplevel, testcase=testcase,
                          build_dir=build_dir, test_dir=build_dir, seed=1,
                          extra_env={"GR_GATE_WINDOWS": str(args.windows)})
    count, failed = get_results(results)
    assert count > 0, "no cocotb test ran"
    assert failed == 0, f"{failed} of {count} gate-level tests failed"
    print((build_dir / "measurements.json").read_text())


if __name__ == "__main__":
    main()
