import fcntl
import hashlib
import os
import re
import shutil
import sys
import zlib
from pathlib import Path

from cocotb_tools import runner as cocotb_runner

ROOT = Path(__file__).resolve().parent.parent
BUILD_ROOT = ROOT / "build"
TOP = "mbst_top"
# the cover points of the test plan are bound into every top-level build
TOP_SOURCES = ("rtl/mbst.f", "dv/cover/cover.f")
MACRO_MODELS = tuple(sorted((ROOT / "rtl/common/asap7_models").glob("*.sv")))
WAIVERS = ROOT / "rtl/lint/verilator.vlt"

# top-level builds that CI tests, as parameter overrides of mbst_top
BUILDS = {
    "default": {},
    "reduced": {"ONLINE_EN": 0, "REPAIR_EN": 0, "OSC_EN": 0},
}

JOBS = int(os.environ.get("MBST_BUILD_JOBS", len(os.sched_getaffinity(0))))

# Uninitialized state and X assignments take random values from the seed,
# so every test starts from a random initial state.
VERILATOR_ARGS = [
    "--assert",
    "--x-assign",
    "unique",
    "--x-initial",
    "unique",
    "-j",
    str(JOBS),
]

# The evaluation code is compiled at -O2. The construction, initial and coverage
# set-up code runs once and is left at the Verilator default of no optimization,
# because its largest files take most of the compile time at -O2.
MAKE_ARGS = ["OPT_FAST=-O2", "OPT_GLOBAL=-O2"]

# Line, branch and user coverage in every build, merged by make coverage. The
# counters added to combinational blocks join blocks that Verilator otherwise
# orders apart, so its false-loop warning is off in these builds.
if os.environ.get("MBST_COVERAGE", "1") != "0":
    VERILATOR_ARGS += ["--coverage-line", "--coverage-user", "-Wno-UNOPTFLAT", "--output-split-cfuncs", "1000"]

cocotb_runner.MAX_PARALLEL_BUILD_JOBS = JOBS

# Builds compile through ccache where it is installed. Paths are hashed relative to the
# repository, so that the copies made by make mutants reuse the objects of the clean build
# and recompile only the files that the changed line reaches.
if shutil.which("ccache"):
    os.environ.setdefault("OBJCACHE", "ccache")
    os.environ.setdefault("CCACHE_DIR", str(BUILD_ROOT / "ccache"))
    os.environ["CCACHE_BASEDIR"] = str(ROOT)

# The Verilator makefile calls python3 with this interpreter's PYTHONPATH,
# so the same interpreter must come first on PATH.
os.environ["PATH"] = os.pathsep.join([str(Path(sys.executable).parent), os.environ["PATH"]])

_builds = {}


class Verilator(cocotb_runner.Verilator):
    # The top-level tests reach the design only through the ports of mbst_top, so its
    # builds make public only the top module's own signals instead of every signal in the
    # design, which Verilator would otherwise have to keep and update. A top-level
    # simulation takes less than half the time. The unit benches still see every signal.
    def _build_command(self):
        verilate, make = super()._build_command()
        if self.hdl_toplevel == TOP:
            index = verilate.index("--public-flat-rw")
            verilate[index:index + 1] = ["--public-depth", "1"]
        return [verilate, make + MAKE_ARGS]


def expand(filelist):
    """Sources and include folders of a .f list, relative to the repository root."""
    words = []
    for line in (ROOT / filelist).read_text().splitlines():
        words += line.split("//")[0].split("#")[0].split()
    files = []
    includes = []
    while words:
        word = words.pop(0)
        if word == "-f":
            nested_files, nested_includes = expand(words.pop(0))
            files += nested_files
            includes += nested_includes
        elif word.startswith("+incdir+"):
            includes += [ROOT / folder for folder in word.split("+")[2:] if folder]
        elif word.startswith(("-", "+")):
            raise ValueError(f"{filelist}: option {word} is not supported here")
        else:
            files.append(ROOT / word)
    return files, includes


def build(toplevel=TOP, sources=TOP_SOURCES, parameters=None, defines=None, name=None):
    """Build a toplevel once per session for each set of sources, parameters and defines."""
    parameters = dict(parameters or {})
    defines = dict(defines or {})
    key = (toplevel, tuple(str(source) for source in sources), tuple(sorted(parameters.items())),
           tuple(sorted(defines.items())))
    if key in _builds:
        if _builds[key] is None:
            raise RuntimeError(f"the build of {toplevel} failed earlier in this session")
        return _builds[key]
    _builds[key] = None

    files = []
    includes = []
    for source in sources:
        if str(source).endswith(".f"):
            listed_files, listed_includes = expand(source)
            files += listed_files
            includes += listed_includes
        else:
            files.append(ROOT / source)
    missing = [str(file) for file in files if not file.is_file()]
    if missing:
        raise FileNotFoundError(f"missing sources: {' '.join(missing)}")

    if name is None:
        words = [toplevel] + [f"{parameter}{value}" for parameter, value in parameters.items()] + list(defines)
        name = re.sub(r"[^\w.-]", "_", "-".join(words))

    # Test files that ask for the same build under different names share the folder of
    # the first one built, which is recorded under a digest of the build. Parallel test
    # workers share build folders too, so one builds while the others wait and then find
    # the build up to date.
    digest = hashlib.sha256(repr((key, VERILATOR_ARGS, MAKE_ARGS)).encode()).hexdigest()[:20]
    record = BUILD_ROOT / "shared" / digest
    record.parent.mkdir(parents=True, exist_ok=True)
    with open(record.with_suffix(".lock"), "w") as shared_lock:
        fcntl.flock(shared_lock, fcntl.LOCK_EX)
        if record.is_file():
            name = record.read_text().strip()
        lock_path = BUILD_ROOT / f"{name}.lock"
        lock_path.parent.mkdir(parents=True, exist_ok=True)
        simulator = Verilator()
        with open(lock_path, "w") as lock:
            fcntl.flock(lock, fcntl.LOCK_EX)
            simulator.build(
                sources=[cocotb_runner.VerilatorControlFile(WAIVERS)] + files,
                includes=includes,
                hdl_toplevel=toplevel,
                parameters=parameters,
                defines=defines,
                build_args=VERILATOR_ARGS,
                build_dir=BUILD_ROOT / name,
            )
        record.write_text(name + "\n")
    _builds[key] = simulator
    return simulator


def run(
    modules,
    toplevel=TOP,
    sources=TOP_SOURCES,
    parameters=None,
    defines=None,
    seed=None,
    testcase=None,
    env=None,
    name=None,
):
    """Run cocotb test modules, given as .py paths or module names, on a shared build, and
    return the folder of the run."""
    if isinstance(modules, (str, Path)):
        modules = [modules]
    names = []
    for module in modules:
        path = Path(module)
        if path.suffix == ".py":
            # put the module's folder first, so that the simulator imports this file
            folder = str(path.resolve().parent)
            if folder in sys.path:
                sys.path.remove(folder)
            sys.path.insert(0, folder)
            names.append(path.stem)
        else:
            names.append(str(module))

    if seed is None:
        seed = zlib.crc32(",".join(names).encode()) & 0x7FFFFFFF or 1

    # Pytest items of one module share its folder, so each writes its coverage under its own name.
    item = os.environ.get("PYTEST_CURRENT_TEST", "").rsplit("::", 1)[-1].split(" ")[0]
    coverage_file = "coverage_" + re.sub(r"[^\w.-]", "_", item) + ".dat" if item else "coverage.dat"

    simulator = build(toplevel, sources, parameters, defines, name)
    test_dir = simulator.build_dir / names[0]
    simulator.test(
        test_module=names,
        hdl_toplevel=toplevel,
        testcase=testcase,
        seed=seed,
        extra_env=env or {},
        plusargs=["+verilator+rand+reset+2", f"+verilator+seed+{seed}", f"+verilator+coverage+file+{coverage_file}"],
        test_dir=test_dir,
    )
    return test_dir
