import argparse
import os
import re
import sys
from pathlib import Path

from cocotb_tools.runner import get_results, get_runner

ROOT = Path(__file__).resolve().parents[2]

# Testbench top and test of each synthesized wrapper, and the file its testbench records the
# speed in
BUILDS = {"gr_lint_payload": ("tb_gate_payload", "payload_job", "measurements.json"),
          "gr_lint_gateway": ("tb_gate_gateway", "gateway_job", "measurements.json"),
          "gr_lint_demod": ("tb_gate_demod", "demod_burst", "measurements/gate_demod.json")}
DEMOD = "gr_lint_demod"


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


def demod_build(carriers, counter_width):
    """Name of the demodulator testbench's build with that carrier count and counter width."""
    sys.path.insert(0, str(ROOT / "dv" / "demod" / "top"))
    from dmd_lib import BUILDS as builds

    for name, cfg in builds.items():
        if (cfg.carriers, cfg.counter_width) == (carriers, counter_width):
            return name
    raise SystemExit(f"no testbench build has {carriers} carriers and a {counter_width}-bit counter")


def main():
    parser = argparse.ArgumentParser(description="Run the gate-level test of a netlist in Icarus.")
    parser.add_argument("top", choices=sorted(BUILDS))
    parser.add_argument("size", type=int, help="windows of the decoder, carriers of the demodulator")
    parser.add_argument("netlist", type=Path)
    parser.add_argument("--counter-width", type=int, help="sample counter bits of the demodulator")
    args = parser.parse_args()

    toplevel, testcase, record = BUILDS[args.top]
    if args.top == DEMOD:
        if args.counter_width is None:
            parser.error("the demodulator needs --counter-width")
        build = demod_build(args.size, args.counter_width)
        label = build
        test_env = {"GR_GATE_BUILD": build}
    else:
        label = f"w{args.size}"
        test_env = {"GR_GATE_WINDOWS": str(args.size)}
    netlist = args.netlist.resolve()
    files, macros = library_files(netlist)
    print(f"{netlist.name}: SRAM macros {', '.join(macros) or 'none'}")
    build_dir = Path(os.environ.get("GR_BUILD_DIR", ROOT / "build")) / "gate" / \
        f"{args.top}_{label}"
    sys.path[:0] = [str(ROOT / "dv" / "gate"), str(ROOT / "dv" / "top"),
                    str(ROOT / "dv" / "demod" / "top"), str(ROOT / "dv" / "demod" / "model")]

    # A record left by an earlier run would hide one that this run did not write.
    record = build_dir / record
    record.unlink(missing_ok=True)

    runner = get_runner("icarus")
    runner.build(sources=[netlist, *files, ROOT / "dv" / "gate" / f"{toplevel}.sv"],
                 hdl_toplevel=toplevel, build_args=["-gno-specify"], build_dir=build_dir,
                 timescale=("1ns", "1ps"))
    results = runner.test(test_module="gate_checks", hdl_toplevel=toplevel, testcase=testcase,
                          build_dir=build_dir, test_dir=build_dir, seed=1, extra_env=test_env)
    count, failed = get_results(results)
    assert count > 0, "no cocotb test ran"
    assert failed == 0, f"{failed} of {count} gate-level tests failed"
    assert record.is_file(), f"the test recorded no speed in {record.name}"
    print(record.read_text())


if __name__ == "__main__":
    main()
