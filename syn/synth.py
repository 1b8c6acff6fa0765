#!/usr/bin/env python3
# =============================================================================
# synth.py : bottom-up unit synthesis, repair and timing
# =============================================================================
"""Synthesize every unit once, time it alone and over its units' models.

Usage: synth.py OUTDIR [UNIT...]. With UNIT names only those units and the
units directly above them are synthesized again, and the netlists, array
shapes and timing models of the others are taken from OUTDIR, except the
models of the units above them.
"""

import concurrent.futures
import os
import re
import shutil
import subprocess
import sys
import time
from pathlib import Path

SYN_DIR = Path(__file__).resolve().parent
sys.path.insert(0, str(SYN_DIR))

import netlist  # noqa: E402

# =============================================================================
# Units
# =============================================================================
# Bottom-up order. Each unit is synthesized with the units it names read as
# black boxes, once for every distinct parameter set of its instances.
UNITS = [
    ("tol_cnp_row",           ()),
    ("tol_cnp",               ("tol_cnp_row",)),
    ("tol_vnp",               ()),
    ("tol_msgmem_arb",        ()),
    ("tol_msgmem_read_mux",   ()),
    ("tol_msgmem_write_mux",  ()),
    ("tol_msgmem_return_mux", ()),
    ("tol_msgmem_bank",       ("tol_msgmem_read_mux", "tol_msgmem_write_mux",
                              "tol_msgmem_return_mux")),
    ("tol_msgmem",            ("tol_msgmem_arb", "tol_msgmem_bank")),
    ("tol_graph",             ()),
    ("tol_iterctl",           ()),
    ("tol_decimate",          ()),
    ("tol_osd",               ()),
    ("tol_bp_engine",         ("tol_cnp", "tol_vnp", "tol_msgmem", "tol_graph", "tol_iterctl",
                              "tol_decimate", "tol_osd")),
    ("tol_csr",               ()),
    ("tol_ingest",            ()),
    ("tol_gkp_llr_lane",      ()),
    ("tol_gkp_llr",           ("tol_gkp_llr_lane",)),
    ("tol_window_store",      ()),
    ("tol_window_load",       ()),
    ("tol_window_fifo",       ()),
    ("tol_window",            ("tol_window_store", "tol_window_load", "tol_window_fifo")),
    ("tol_commit",            ()),
    ("tol_top",               ("tol_csr", "tol_ingest", "tol_gkp_llr", "tol_window",
                              "tol_bp_engine", "tol_commit")),
]
CHILDREN = dict(UNITS)
TOP = "tol_top"

RAM_WRAPPERS = ("tol_ram_1r1w", "tol_ram_1p")

MACROS = ["fakeregfile_128x64", "fakeregfile_64x64", "fakeregfile_32x46",
          "fakeram7_256x256", "fakeram7_64x256", "fakeram7_128x64", "fakeram7_256x32"]

CORNER_LIBS = ["asap7sc7p5t_AO_RVT_{}_nldm_211120.lib.gz",
               "asap7sc7p5t_INVBUF_RVT_{}_nldm_220122.lib.gz",
               "asap7sc7p5t_OA_RVT_{}_nldm_211120.lib.gz",
               "asap7sc7p5t_SIMPLE_RVT_{}_nldm_211120.lib.gz",
               "asap7sc7p5t_SEQ_RVT_{}_nldm_220123.lib"]

PARAMETER_LINE = re.compile(r"^\s*parameter\s+(?:int\s+unsigned|int|bit|logic)\b[^=]*?(\w+)\s*=",
                            re.M)
RESIZED_PORT = re.compile(r"Resizing cell port (\S+) from")


class FlowError(Exception):
    pass


def log(message):
    print(f"{time.strftime('%H:%M:%S')} {message}", flush=True)


# =============================================================================
# Settings
# =============================================================================
class Flow:
    def __init__(self, out):
        self.out = out
        self.rtl = Path(os.environ.get("SYN_RTL", "rtl")).resolve()
        self.timeout = int(os.environ.get("SYN_TIMEOUT", "0")) or None
        self.jobs = max(1, int(os.environ.get("SYN_JOBS", "2")))
        self.start = os.environ.get("SYN_FROM", "synth")
        if self.start not in ("synth", "repair", "sta"):
            raise FlowError("SYN_FROM must be synth, repair or sta")
        self.until = os.environ.get("SYN_UNTIL", "sta")
        if self.until not in ("synth", "sta"):
            raise FlowError("SYN_UNTIL must be synth or sta")
        # The platform's speed script did not finish tol_ingest (20,000 gates)
        # in 27 minutes, so the area script is the default.
        self.abc = os.environ.get("SYN_ABC", "area")
        if self.abc not in ("area", "speed"):
            raise FlowError("SYN_ABC must be area or speed")
        flow_home = os.environ.get("FLOW_HOME")
        if not flow_home:
            raise FlowError("FLOW_HOME is not set")
        platform = Path(flow_home) / "platforms" / "asap7"
        lib_dir = platform / "lib" / "NLDM"
        self.slow_libs = [lib_dir / name.format("SS") for name in CORNER_LIBS]
        self.fast_libs = [lib_dir / name.format("FF") for name in CORNER_LIBS]
        self.macro_libs = [lib_dir / f"{macro}.lib" for macro in MACROS]
        self.dff_lib = self.slow_libs[-1]
        self.tech_lef = platform / "lef" / "asap7_tech_1x_201209.lef"
        self.cell_lef = platform / "lef" / "asap7sc7p5t_28_R_1x_220121a.lef"
        self.macro_lefs = [platform / "lef" / f"{macro}.lef" for macro in MACROS]
        for path in (self.slow_libs + self.fast_libs + self.macro_libs
                     + [self.tech_lef, self.cell_lef] + self.macro_lefs):
            if not path.is_file():
                raise FlowError(f"missing {path}")
        for tool in ("yosys", "sta", "openroad"):
            if shutil.which(tool) is None:
                raise FlowError(f"{tool} not found")
        sdc = (SYN_DIR / "tol_top.sdc").read_text()
        match = re.search(r"^set clock_period (\d+)", sdc, re.M)
        if not match:
            raise FlowError("no clock_period in tol_top.sdc")
        self.period = match.group(1)
        self.env = dict(os.environ, TMPDIR="/tmp", TERM=os.environ.get("TERM", "dumb"))

    def run(self, command, folder, name, env=None):
        """Run one tool with /usr/bin/time, its log in folder/name.log."""
        with open(folder / f"{name}.log", "w") as handle:
            try:
                result = subprocess.run(
                    ["/usr/bin/time", "-v", "-o", str(folder / f"{name}.time")] + command,
                    stdout=handle, stderr=subprocess.STDOUT, timeout=self.timeout,
                    env=dict(self.env, **(env or {})))
            except subprocess.TimeoutExpired as error:
                raise FlowError(f"{name} timed out in {folder}") from error
        if result.returncode != 0:
            raise FlowError(f"{name} failed in {folder} (exit {result.returncode})")

    def blackbox_args(self, names):
        args = []
        for name in dict.fromkeys(list(names) + MACROS):
            args += ["--blackboxed-module", name]
        return args

    def modules(self):
        """Module names of the source list, one module to a file."""
        names = []
        for line in (self.rtl / "tol_top.f").read_text().splitlines():
            if not line.startswith("rtl/"):
                continue
            path = self.rtl / line[len("rtl/"):]
            if re.search(rf"^module\s+{re.escape(path.stem)}\b", path.read_text(), re.M):
                names.append(path.stem)
        return names

    def declared(self, module):
        source = self.rtl / f"{module}.sv"
        if not source.is_file():
            raise FlowError(f"no source file for {module}")
        return PARAMETER_LINE.findall(source.read_text())


# =============================================================================
# Parameters
# =============================================================================
def variant_name(module, declared, groups, params):
    """The module name for one parameter set, the plain name when it is alone."""
    if len(groups) == 1:
        return module
    differing = sorted(name for name in declared
                       if len({group.get(name) for group in groups}) > 1)
    return module + "".join(f"_{name}{params[name]}" for name in differing)


def normalized(params):
    return {name: netlist.value_of(value) for name, value in params.items()}


def elaborate_parameters(flow, sources):
    """Parameter sets of every unit, read top-down from elaborated parents.

    Returns the variants by name, each with its module, the -G overrides of
    its declared parameters and the full parameter set of its instances.
    """
    folder = flow.out / "params"
    folder.mkdir(parents=True, exist_ok=True)
    variants = {TOP: {"module": TOP, "overrides": {}, "params": {}, "instances": 1}}
    level = [TOP]
    while level:
        found = {}

        def elaborate(name):
            variant = variants[name]
            module = variant["module"]
            children = CHILDREN[module]
            if not children:
                return
            # Every other module is a black box here, which keeps this pass
            # short. A unit placed inside one of them would go missing and fail
            # the check below.
            reads = "".join(f"read_liberty -lib {lib}\n" for lib in flow.macro_libs)
            others = [other for other in flow.modules() if other != module]
            args = " ".join(flow.blackbox_args(others)
                            + [f"-G {key}={value}" for key, value in variant["overrides"].items()])
            script = folder / f"{name}.ys"
            script.write_text(
                reads
                + "read_slang -D SYNTHESIS --keep-hierarchy --compat=vcs --ignore-assertions "
                + "--unroll-limit=200000 "
                + f"--top {module} {args} -f {sources}\n"
                + f"hierarchy -top {module}\n"
                + f"write_verilog -noattr {folder / name}.v\n")
            flow.run(["yosys", "-q", "-s", str(script)], folder, name)

        failures = parallel(flow, elaborate, level)
        if failures:
            raise FlowError("; ".join(failures.values()))
        for name in level:
            variant = variants[name]
            children = CHILDREN[variant["module"]]
            if not children:
                continue
            modules = netlist.read_modules((folder / f"{name}.v").read_text())
            seen = set()
            for instance in netlist.instances(modules, set(children)):
                seen.add(instance["module"])
                found.setdefault(instance["module"], []).append(
                    (name, variant["instances"], normalized(instance["params"])))
            missing = set(children) - seen
            if missing:
                raise FlowError(f"no instance of {', '.join(sorted(missing))} in {name}")
        level = []
        for module, instances in found.items():
            for name, record in split_variants(flow, module, instances).items():
                variants[name] = record
                level.append(name)
    lines = []
    for name, record in variants.items():
        overrides = " ".join(f"{key}={value}" for key, value in record["overrides"].items())
        lines.append(f"{name:<24} {record['module']:<16} {record['instances']:>4}  {overrides}")
    (flow.out / "variants.txt").write_text("\n".join(lines) + "\n")
    return variants


def split_variants(flow, module, instances):
    """One variant of module for each distinct set of declared parameters."""
    declared = flow.declared(module)
    groups = []
    for _, _, params in instances:
        key = {name: params[name] for name in declared if name in params}
        if key not in groups:
            groups.append(key)
    result = {}
    for key in groups:
        name = variant_name(module, declared, groups, key)
        members = [(count, params) for _, count, params in instances
                   if {n: params[n] for n in declared if n in params} == key]
        if any(params != members[0][1] for _, params in members):
            raise FlowError(f"instances of {module} with the declared parameters {key} "
                            f"differ in their derived parameters")
        result[name] = {"module": module, "overrides": key, "params": members[0][1],
                        "instances": sum(count for count, _ in members)}
    return result


def child_variant(variants, instance):
    """The variant an instance of a black-boxed unit stands for, checked."""
    params = normalized(instance["params"])
    for name, record in variants.items():
        if record["module"] != instance["module"]:
            continue
        if all(params.get(key) == value for key, value in record["overrides"].items()):
            if params != record["params"]:
                raise FlowError(f"{instance['parent']}/{instance['path']}: parameters differ "
                                f"from the synthesized copy {name}")
            return name
    raise FlowError(f"{instance['parent']}/{instance['path']}: no synthesized copy of "
                    f"{instance['module']} has its parameters")


# =============================================================================
# Steps of one unit
# =============================================================================
def synthesize(flow, sources, name, record):
    folder = flow.out / name
    if folder.exists():
        shutil.rmtree(folder)
    folder.mkdir(parents=True)
    module = record["module"]
    overrides = " ".join(f"-G {key}={value}" for key, value in record["overrides"].items())
    env = {"SYN_TOP": module, "SYN_NAME": name, "SYN_PARAMS": overrides,
           "SYN_BLACKBOX": " ".join(CHILDREN[module]), "SYN_FILELIST": str(sources),
           "SYN_OUT": str(folder), "SYN_PERIOD": flow.period,
           "SYN_LIBS": " ".join(map(str, flow.slow_libs)), "SYN_DFF_LIB": str(flow.dff_lib),
           "SYN_MACRO_LIBS": " ".join(map(str, flow.macro_libs)), "SYN_ABC": flow.abc}
    started = time.time()
    flow.run(["yosys", "-q", "-l", str(folder / "yosys.full.log"), "-c",
              str(SYN_DIR / "synth.tcl")], folder, "yosys", env)
    # A black box keeps the ports of its first instance, so an instance of
    # another width would be cut down to it without an error.
    resized = RESIZED_PORT.findall((folder / "yosys.full.log").read_text())
    if resized:
        raise FlowError(f"{name}: ports resized to a black box, {resized[0]}")
    log(f"{name}: yosys {time.time() - started:.0f} s")


def array_shapes(flow, sources, name, record):
    """arrays.txt: every RAM wrapper instance of the unit with its shape."""
    folder = flow.out / name
    folder.mkdir(parents=True, exist_ok=True)
    module = record["module"]
    args = " ".join(flow.blackbox_args(list(CHILDREN[module]) + list(RAM_WRAPPERS))
                    + [f"-G {key}={value}" for key, value in record["overrides"].items()])
    script = folder / "arrays.ys"
    script.write_text(
        "".join(f"read_liberty -lib {lib}\n" for lib in flow.macro_libs)
        + "read_slang -D SYNTHESIS --keep-hierarchy --compat=vcs --ignore-assertions "
        + f"--unroll-limit=200000 --top {module} {args} -f {sources}\n"
        + f"hierarchy -top {module}\n"
        + f"write_verilog -noattr {folder / 'arrays.v'}\n")
    flow.run(["yosys", "-q", "-s", str(script)], folder, "arrays")
    modules = netlist.read_modules((folder / "arrays.v").read_text())
    lines = []
    for instance in netlist.instances(modules, set(RAM_WRAPPERS)):
        # keep-hierarchy names each module copy after its instance path
        parent = instance["parent"].split("$", 1)[1] if "$" in instance["parent"] else ""
        scope = parent.split(".", 1)[1] + "." if "." in parent else ""
        params = {key: netlist.value_of(value) for key, value in instance["params"].items()}
        if "DEPTH" not in params or "WIDTH" not in params:
            raise FlowError(f"{name}: {scope}{instance['path']} has no DEPTH or WIDTH")
        lines.append(f"array {scope}{instance['path']} {instance['module']} "
                     f"{params['DEPTH']} {params['WIDTH']}\n")
    (folder / "arrays.txt").write_text("".join(sorted(lines)) + "end\n")


def link(flow, variants, name):
    """linked.v: the unit's netlist with its black boxes named after their copies."""
    folder = flow.out / name
    source = folder / "netlist.v"
    if not source.is_file():
        raise FlowError(f"{name}: no netlist")
    modules = netlist.read_modules(source.read_text())
    if list(modules) != [name]:
        raise FlowError(f"{name}: netlist holds {', '.join(modules)}, not {name} alone")
    children = set(CHILDREN[variants[name]["module"]])
    used = {}

    def rename(instance):
        instance["parent"] = name
        child = child_variant(variants, instance)
        used[child] = used.get(child, 0) + 1
        return child

    lines = netlist.relink(modules[name], children, rename)
    if children and not used:
        raise FlowError(f"{name}: no black-boxed unit left in the netlist")
    (folder / "linked.v").write_text("".join(lines))
    result = subprocess.run([sys.executable, str(SYN_DIR / "abstract.py"), str(source),
                             name, str(folder / "abstract")], capture_output=True, text=True)
    if result.returncode != 0:
        raise FlowError(f"{name}: {result.stderr.strip() or 'abstract.py failed'}")
    (folder / "children.txt").write_text(
        "".join(f"{child} {count}\n" for child, count in sorted(used.items())))
    return used


def repair(flow, name, children):
    folder = flow.out / name
    env = {"REPAIR_TOP": name, "REPAIR_NETLIST": str(folder / "linked.v"),
           "REPAIR_ABSTRACTS": " ".join(str(flow.out / child / "abstract" / child)
                                        for child in children),
           "REPAIR_OUT": str(folder), "REPAIR_SDC": str(SYN_DIR / "tol_top.sdc"),
           "REPAIR_SLOW_LIBS": " ".join(map(str, flow.slow_libs)),
           "REPAIR_FAST_LIBS": " ".join(map(str, flow.fast_libs)),
           "REPAIR_MACRO_LIBS": " ".join(map(str, flow.macro_libs)),
           "REPAIR_LEFS": " ".join(map(str, [flow.tech_lef, flow.cell_lef] + flow.macro_lefs))}
    started = time.time()
    flow.run(["openroad", "-no_splash", "-exit", str(SYN_DIR / "repair.tcl")],
             folder, "repair", env)
    if not (folder / "repaired.v").is_file():
        raise FlowError(f"{name}: repair wrote no netlist")
    log(f"{name}: repair {time.time() - started:.0f} s")


def sta(flow, folder, top, netlists, label, abstracts, models=()):
    folder.mkdir(parents=True, exist_ok=True)
    env = {"STA_TOP": top, "STA_NETLISTS": " ".join(map(str, netlists)),
           "STA_SDC": str(SYN_DIR / "tol_top.sdc"), "STA_OUT": str(folder),
           "STA_ABSTRACTS": " ".join(map(str, abstracts)),
           "STA_MODELS": " ".join(map(str, models)),
           "STA_SLOW_LIBS": " ".join(map(str, flow.slow_libs)),
           "STA_FAST_LIBS": " ".join(map(str, flow.fast_libs)),
           "STA_MACRO_LIBS": " ".join(map(str, flow.macro_libs))}
    started = time.time()
    flow.run(["sta", "-no_splash", "-no_init", "-exit", str(SYN_DIR / "sta.tcl")],
             folder, "sta", env)
    if "sta done" not in (folder / "sta.log").read_text():
        raise FlowError(f"sta did not finish in {folder}")
    log(f"{label}: sta {time.time() - started:.0f} s")


def model_stem(flow, name):
    return flow.out / name / "model" / name


def model(flow, name, children):
    """The unit's timing models at both corners, over the models of its children."""
    folder = flow.out / name / "model"
    folder.mkdir(parents=True, exist_ok=True)
    stems = [model_stem(flow, child) for child in children]
    env = {"MODEL_TOP": name, "MODEL_NETLIST": str(flow.out / name / "repaired.v"),
           "MODEL_SDC": str(SYN_DIR / "tol_top.sdc"), "MODEL_OUT": str(folder),
           "MODEL_CHILDREN": " ".join(map(str, stems)),
           "MODEL_SLOW_LIBS": " ".join(map(str, flow.slow_libs)),
           "MODEL_FAST_LIBS": " ".join(map(str, flow.fast_libs)),
           "MODEL_MACRO_LIBS": " ".join(map(str, flow.macro_libs))}
    started = time.time()
    flow.run(["sta", "-no_splash", "-no_init", "-exit", str(SYN_DIR / "model.tcl")],
             folder, "model", env)
    if "model done" not in (folder / "model.log").read_text():
        raise FlowError(f"{name}: model step did not finish")
    for corner in ("slow", "fast"):
        if not (folder / f"{name}_{corner}.lib").is_file():
            raise FlowError(f"{name}: no {corner} model")
    log(f"{name}: model {time.time() - started:.0f} s")
    if children:
        sta(flow, flow.out / name / "sta_models", name, [flow.out / name / "repaired.v"],
            f"{name} with unit models", [], stems)


# =============================================================================
# Whole flow
# =============================================================================
def parallel(flow, work, names):
    """Run work(name) for every name, SYN_JOBS at a time; the failures by name."""
    failures = {}
    with concurrent.futures.ThreadPoolExecutor(max_workers=flow.jobs) as pool:
        futures = {pool.submit(work, name): name for name in names}
        for future in concurrent.futures.as_completed(futures):
            try:
                future.result()
            except (FlowError, netlist.NetlistError, OSError) as error:
                failures[futures[future]] = str(error)
                log(f"{futures[future]}: FAILED: {error}")
    return failures


def main():
    if len(sys.argv) < 2:
        sys.exit("usage: synth.py OUTDIR [UNIT...]")
    out = Path(sys.argv[1])
    out.mkdir(parents=True, exist_ok=True)
    out = out.resolve()
    try:
        flow = Flow(out)
        rtl = flow.rtl
        sources = out / "sources.f"
        sources.write_text((rtl / "tol_top.f").read_text().replace("rtl/", f"{rtl}/"))
        started = time.time()
        variants = elaborate_parameters(flow, sources)
        log(f"parameters: {len(variants)} units in {time.time() - started:.0f} s")
    except (FlowError, netlist.NetlistError) as error:
        sys.exit(f"synth: {error}")

    chosen = sys.argv[2:]
    unknown = [unit for unit in chosen if unit not in CHILDREN and unit not in variants]
    if unknown:
        sys.exit(f"synth: unknown unit {', '.join(unknown)}")
    selected = [name for name, record in variants.items()
                if not chosen or name in chosen or record["module"] in chosen]
    # A parent's netlist keeps the parameters of its black boxes, derived ones
    # included, as they were when it was synthesized. The parents of the units
    # named are synthesized again, so that a unit whose derived parameters
    # changed still matches the instances in them.
    named = {variants[name]["module"] for name in selected}
    selected += [name for name, record in variants.items()
                 if name not in selected and named & set(CHILDREN[record["module"]])]
    # largest units first, so the long runs overlap
    order = {module: index for index, (module, _) in enumerate(UNITS)}
    weight = {"tol_osd": 0, "tol_window": 0, "tol_msgmem_arb": 1, "tol_vnp": 2, "tol_gkp_llr": 3,
              "tol_commit": 4, "tol_graph": 5}
    selected.sort(key=lambda name: (weight.get(variants[name]["module"], 9),
                                    order[variants[name]["module"]]))
    failures = {}

    if flow.start == "synth":
        failures.update(parallel(flow, lambda name: synthesize(flow, sources, name,
                                                               variants[name]), selected))

    # array shapes of the units named, and of any unit without them
    failures.update({name + " arrays": error for name, error in parallel(
        flow, lambda name: array_shapes(flow, sources, name, variants[name]),
        [name for name in variants if name not in failures
         and (name in selected or not (flow.out / name / "arrays.txt").is_file())]).items()})

    links = {}
    for name in variants:
        if name in failures:
            continue
        try:
            links[name] = link(flow, variants, name)
        except (FlowError, netlist.NetlistError) as error:
            failures[name] = str(error)
            log(f"{name}: FAILED: {error}")

    # A unit without a netlist still gets pin views from its elaborated ports,
    # so the unit above it can be repaired and timed alone.
    for name, record in variants.items():
        elaborated = flow.out / "params" / f"{name}.v"
        if name in links or not elaborated.is_file():
            continue
        result = subprocess.run([sys.executable, str(SYN_DIR / "abstract.py"), str(elaborated),
                                 name, str(flow.out / name / "abstract"), record["module"]],
                                capture_output=True, text=True)
        if result.returncode == 0:
            log(f"{name}: pin views from the elaborated ports")

    if flow.until == "synth":
        for name, error in sorted(failures.items()):
            print(f"synth {name}: {error}", file=sys.stderr)
        sys.exit(1 if failures else 0)

    def unit_steps(name):
        if flow.start in ("synth", "repair"):
            repair(flow, name, sorted(links[name]))
        folder = flow.out / name
        abstracts = [flow.out / child / "abstract" / f"{child}.lib"
                     for child in sorted(links[name])]
        sta(flow, folder / "sta_repaired", name, [folder / "repaired.v"], f"{name} repaired",
            abstracts)

    # units named on the command line, and any unit not yet repaired
    steps = [name for name in variants
             if name in links and name not in failures
             and (name in selected or not (flow.out / name / "repaired.v").is_file())]
    failures.update(parallel(flow, unit_steps, steps))

    # Timing models bottom-up. A unit is modelled as soon as every unit below
    # it has a model, and timed over those models, so every path between two
    # units is timed at the level of their common parent.
    # A unit keeps the models of an earlier run unless it was named, has no
    # finished model, or sits above a unit that gets a new one.
    def finished(name):
        log = flow.out / name / "model" / "model.log"
        return log.is_file() and "model done" in log.read_text() and all(
            (flow.out / name / "model" / f"{name}_{corner}.lib").is_file()
            for corner in ("slow", "fast"))

    stale = {name for name in variants if name in selected or not finished(name)}
    grew = True
    while grew:
        above = {name for name in links if name not in stale and set(links[name]) & stale}
        grew = bool(above)
        stale |= above
    modelled = {name for name in variants if name in links and name not in stale
                and name not in failures}
    pending = {name for name in variants if name in links and name not in failures
               and name not in modelled}
    with concurrent.futures.ThreadPoolExecutor(max_workers=flow.jobs) as pool:
        running = {}
        while pending or running:
            for name in sorted(pending):
                if all(child in modelled for child in links[name]):
                    pending.discard(name)
                    running[pool.submit(model, flow, name, sorted(links[name]))] = name
            if not running:
                break
            done, _ = concurrent.futures.wait(running,
                                              return_when=concurrent.futures.FIRST_COMPLETED)
            for future in done:
                name = running.pop(future)
                try:
                    future.result()
                    modelled.add(name)
                except (FlowError, OSError) as error:
                    failures[name + " model"] = str(error)
                    log(f"{name} model: FAILED: {error}")
    for name in sorted(pending):
        failures.setdefault(name + " model", "not modelled, a unit below has no model")
    if TOP not in modelled:
        failures.setdefault(TOP + " model", "tol_top not timed over the unit models")

    for name, error in sorted(failures.items()):
        print(f"synth {name}: {error}", file=sys.stderr)
    result = subprocess.run([sys.executable, str(SYN_DIR / "summary.py"), str(out)])
    sys.exit(1 if failures or result.returncode else 0)


if __name__ == "__main__":
    main()
