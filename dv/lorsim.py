"""Build and run a cocotb test on Verilator from pytest."""

import os
import shutil
from pathlib import Path

from cocotb_tools.check_results import get_results
import cocotb_tools.runner as runner_module
from cocotb_tools.runner import get_runner

REPO = Path(__file__).resolve().parents[1]
DV = REPO / "dv"
# A mutant run points this at a patched copy of the repository
SRC_ROOT = Path(os.environ.get("LOR_SRC_ROOT", REPO))


def read_filelist(name):
    """Return the source paths of an rtl/*.f list, following -f and +define."""
    sources, defines = [], {}
    for raw in (SRC_ROOT / "rtl" / name).read_text().splitlines():
        line = raw.strip()
        if not line or line.startswith("//"):
            continue
        if line.startswith("+define+"):
            key, _, value = line[len("+define+"):].partition("=")
            defines[key] = value or 1
        elif line.startswith("-f "):
            sub_sources, sub_defines = read_filelist(Path(line[3:]).name)
            sources += sub_sources
            defines.update(sub_defines)
        else:
            sources.append(SRC_ROOT / line)
    return sources, defines


def build_root():
    return Path(os.environ.get("LOR_BUILD", REPO / "build"))


def run(name, toplevel, test_module, sources=None, filelist=None, defines=None,
        parameters=None, extra_env=None, testcase=None, seed=12345,
        build_args=None, checkers=None):
    """Build `toplevel` into build/<name> and run `test_module`.

    Fails the calling pytest test when a cocotb test fails or when the
    results file is missing.
    """
    srcs = list(sources or [])
    defs = dict(defines or {})
    if filelist:
        fl_srcs, fl_defs = read_filelist(filelist)
        srcs = fl_srcs + srcs
        defs.update(fl_defs)
    # The bind file list only elaborates against the whole design
    if checkers is None:
        checkers = toplevel == "lor_top"
    if checkers:
        chk_srcs, _ = read_filelist("lor_chk.f")
        srcs += [s for s in chk_srcs if s not in srcs]
    build_dir = build_root() / name
    args = [
        "--assert", "-Wno-fatal", "-Wno-WIDTHCONCAT", "--x-assign", "unique",
        "--x-initial", "unique", "-O2", "--timing",
        "-CFLAGS", "-O1",
    ] + list(build_args or [])
    # ccache keeps one-line RTL changes (mutants) to a short rebuild
    if shutil.which("ccache"):
        os.environ.setdefault("OBJCACHE", "ccache")
    # The runner's make parallelism is a module constant
    runner_module.MAX_PARALLEL_BUILD_JOBS = int(os.environ.get("LOR_BUILD_JOBS", "4"))
    runner = get_runner("verilator")
    runner.build(
        sources=[str(s) for s in srcs],
        hdl_toplevel=toplevel,
        defines=defs,
        parameters=parameters or {},
        build_args=args,
        build_dir=build_dir,
        always=False,
    )
    env = {"PYTHONPATH": os.pathsep.join([str(DV), os.environ.get("PYTHONPATH", "")])}
    env.update(extra_env or {})
    results = runner.test(
        test_module=test_module,
        hdl_toplevel=toplevel,
        testcase=testcase,
        seed=seed,
        build_dir=build_dir,
        test_dir=build_dir,
        extra_env=env,
        plusargs=["+verilator+rand+reset+2", f"+verilator+seed+{seed}"],
        results_xml=str(build_dir / f"results_{test_module.split('.')[-1]}.xml"),
    )
    num_tests, num_failed = get_results(results)
    assert num_tests > 0, f"{name}: no cocotb test ran"
    assert num_failed == 0, f"{name}: {num_failed} of {num_tests} cocotb tests failed"
