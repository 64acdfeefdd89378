"""Gate-level simulation of the smallest configuration's synthesized acg_top (make gl).

Builds the netlist of `make synth SYN_CFG=small SYN_UNITS=top` (GL_NETLIST, default the
flow's synthesized netlist 1_2_yosys.v) in Icarus Verilog with the ASAP7 standard-cell models
of the flow (platforms/asap7/verilog/stdcell: the RVT libraries and empty.v) and the
project's RAM macro models (rtl/common/tech/asap7/models; the clock-gate cell from the
standard-cell library), and runs the cocotb tests of dv/gl/gl_top.py on it. A missing
netlist, model folder or tool fails; the run fails unless every test ran and passed.
"""

import os
import shutil
import sys
from pathlib import Path

from cocotb_tools.runner import get_results, get_runner

ROOT = Path(__file__).resolve().parents[2]
# cocotb's runner hands the simulator this sys.path as PYTHONPATH: dv/ (acg_env) and dv/gl.
for _p in (str(ROOT / "dv"), str(ROOT / "dv" / "gl")):
    if _p not in sys.path:
        sys.path.insert(0, _p)
NETLIST = Path(os.environ.get(
    "GL_NETLIST", ROOT / "build/syn/small/results/asap7/acg_top_small/base/1_2_yosys.v"))
MODELS = ROOT / "rtl/common/tech/asap7/models/models.f"
# The project's own model of the clock-gate cell is for Verilator; the library has the cell.
LIB_CELLS = {"ICGx1_ASAP7_75t_R.sv"}
TESTS = ["gl_reset", "gl_regs"]


def stdcell_models():
    flow = os.environ.get("FLOW_HOME")
    assert flow, "FLOW_HOME is not set to the OpenROAD flow (ASAP7 cell models)"
    lib = Path(flow) / "platforms/asap7/verilog/stdcell"
    files = sorted(lib.glob("*RVT*.v")) + [lib / "empty.v"]
    assert lib.is_dir() and len(files) > 1 and files[-1].exists(), \
        f"ASAP7 standard-cell models not found in {lib}"
    return files


def ram_models():
    files = []
    for line in MODELS.read_text().splitlines():
        line = line.split("//")[0].strip()
        if line and Path(line).name not in LIB_CELLS:
            files.append(ROOT / line)
    return files


def test_gl():
    assert shutil.which("iverilog") and shutil.which("vvp"), "Icarus Verilog not on PATH"
    assert NETLIST.is_file(), f"netlist {NETLIST} not found (make synth SYN_CFG=small " \
                              f"SYN_UNITS=top)"
    build = ROOT / "build/gl"
    runner = get_runner("icarus")
    runner.build(sources=[NETLIST] + ram_models() + stdcell_models(), hdl_toplevel="acg_top",
                 build_dir=str(build), build_args=["-g2012"], timescale=("1ps", "1ps"),
                 always=True)
    results = runner.test(test_module="gl_top", hdl_toplevel="acg_top", build_dir=str(build),
                          test_dir=str(build), testcase=TESTS,
                          extra_env={"ACG_CFG": "small"},
                          results_xml=str(build / "results.xml"))
    num_tests, num_failed = get_results(results)
    assert num_tests == len(TESTS), f"gate level: {num_tests} of {len(TESTS)} tests ran"
    assert num_failed == 0, f"gate level: {num_failed} of {num_tests} tests failed"
