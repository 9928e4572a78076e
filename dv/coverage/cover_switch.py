"""Coverage switch for the benches that run Verilator themselves, as dv/vsim does."""
import os
import tempfile

ROOT = os.path.dirname(os.path.dirname(os.path.dirname(os.path.abspath(__file__))))


def enabled():
    return bool(os.environ.get("SDM_COVERAGE"))


def build_folder(folder):
    """Coverage builds sit beside the plain ones, never inside them, because
    verilated.mk searches the parent folder for files of the same prefix."""
    return folder.rstrip("/") + "_coverage" if enabled() else folder


def build_options():
    if not enabled():
        return []
    # Run-once code, with its one large coverage table function, is compiled
    # without optimization, as dv/vsim does
    return ["--coverage-line", "--coverage-user", "-f", "dv/coverage/cover.f",
            "-MAKEFLAGS", "VM_USER_CFLAGS=-DVL_TIME_CONTEXT", "-MAKEFLAGS", "OPT_FAST=-O1",
            "-MAKEFLAGS", "OPT_GLOBAL=-O1"]


def run_options(top):
    """One data file per run, so runs that share a build never overwrite each other."""
    if not enabled():
        return []
    data = os.environ.get("SDM_COVERAGE_DATA") or os.path.join(ROOT, "build", "coverage", "data",
                                                               "manual")
    os.makedirs(data, exist_ok=True)
    # The marker records the run, so a run that writes no data fails the report
    handle, path = tempfile.mkstemp(prefix=top + ".", suffix=".run", dir=data)
    os.close(handle)
    return ["+verilator+coverage+file+" + path[:-len(".run")] + ".dat"]
