#!/usr/bin/env python3
"""Equivalence check of one row of mutants.tsv against the product.

The row's fault is planted in a copy of its file whose module is renamed
<module>_mutant. For every distinct set of parameter values that the
module's instances take in rpe_top (read from slang's AST), yosys reads the
product's module and the copy with read_slang, flattens each, and builds a
miter of the two (every input shared, every output compared), which it
writes as an AIG. ABC's dprove then proves that the miter's output never
rises, or finds an input sequence that raises it.

Both copies start from the same state, every register zero, and the 'x
constants of the front end are tied to zero in both alike. The proof then
holds for every input sequence from that state, reset included.

A module that instantiates others is first proved with those instances cut
out: each is read as a black box and removed, its inputs become outputs of
the miter and its outputs become inputs shared by both copies. The
instances are the same in both, which is checked, so a proof of the cut
miter holds for the whole module. Only a cut miter that is not proved goes
on to the flattened one, whose verdict then stands.

The front end refuses interface ports on a black box, so a module whose
instances have them is cut again with each instance read from a shell of
its header (--keep-hierarchy). An instance input that differs between the
copies is left out of that miter only when the instance, elaborated in the
product, has no cell or other port that reads it. Any other difference
leaves the cut undecided.

Prints one line "RESULT <proved|differs|undecided> <config> <seconds>" and
exits 0 only when the row is proved equivalent.
"""
import argparse
import json
import pathlib
import re
import resource
import signal
import subprocess
import sys
import time

HERE = pathlib.Path(__file__).resolve().parent
sys.path.insert(0, str(HERE))
from switch_rows import RowError, locate, read_table  # noqa: E402

CONFIGS = {
    "full": [],
    "small": ["-DRPE_CONFIG_SMALL"],
    "full_800g": ["-DRPE_CONFIG_800G"],
    "small_800g": ["-DRPE_CONFIG_800G", "-DRPE_CONFIG_SMALL"],
}

# the front end's 'x constants go to zero before any optimization can pick a value for them
READ = """\
read_slang {defines} {overrides} -f rtl/rpe.f {files} --top {read_top}{boxes}
{unwrap}hierarchy -top {top}
proc
{cut}flatten
hierarchy -top {top}
setundef -zero
opt -full
write_rtlil {rtlil}
"""

MITER = """\
read_rtlil {gold}
read_rtlil {gate}
{drop}miter -equiv -flatten {top} {top}_mutant miter
hierarchy -top miter
flatten
opt -full
memory_map
opt -fast
async2sync
setundef -zero -init
techmap
opt -fast -nodffe -nosdff
dffunmap
aigmap
opt_clean
stat
write_aiger -zinit {aig}
"""


# the instances of the row's module come from shells, so they stay as cells whatever their ports
SHELL_READ = """\
read_slang {defines} {overrides} -f {list} {files} --top {top} --keep-hierarchy
hierarchy -top {top}
proc
tee -q -o {cut} dump {cells}
expose -evert {cells}
select -assert-none {cells}
hierarchy -top {top}
setundef -zero
opt -full
write_json {json}
write_rtlil {rtlil}
"""

READERS = """\
read_slang {defines} {overrides} -f {list} --top {top} --keep-hierarchy
hierarchy -top {top}
proc
setundef -zero
opt -full
write_json {json}
"""


# interface ports of a module header, as (interface, modport, port)
def interface_ports(path, module):
    header = shell(path, module)
    return re.findall(r"^\s*(rpe_\w+_if)\.(\w+)\s+(\w+)\s*[,)]", header, re.M)


# A module with interface ports cannot be the top of read_slang, so it is read as the only
# instance of a wrapper with --keep-hierarchy. Its own module then has one port per interface
# member, and it becomes the top once the wrapper is dropped.
def wrapper(work, name, ports, overrides):
    parameters = ", ".join(f".{key}({value})" for key, value in
                           re.findall(r"-G (\w+)=(\S+)", overrides))
    lines = [f"module {name}_wrap;"]
    lines += [f"  {kind} {port} ();" for kind, _, port in ports]
    connections = ", ".join(f".{port}({port}.{modport})" for _, modport, port in ports)
    lines += [f"  {name} {'#(' + parameters + ') ' if parameters else ''}u ({connections});", "endmodule", ""]
    path = work / f"{name}_wrap.sv"
    path.write_text("\n".join(lines))
    return path


def plant(root, row, out):
    source = (root / row["file"]).read_text()
    lines = source.split("\n")
    index = locate(lines, row)
    indent = lines[index][: len(lines[index]) - len(lines[index].lstrip())]
    lines[index] = indent + row["new"]
    module = pathlib.Path(row["file"]).stem
    text, count = re.subn(rf"^module\s+{module}\b", f"module {module}_mutant", "\n".join(lines),
                          count=1, flags=re.M)
    if count != 1:
        raise RowError(f"{row['id']}: no module {module} in {row['file']}")
    out.write_text(text)
    return module, index + 1


# parameter values of every instance of the module in the product, one entry per distinct set
def instance_parameters(root, module, defines, scratch):
    dump = scratch / "top.json"
    subprocess.run(["slang", "--top", "rpe_top", "-q", *defines, "-f", "rtl/rpe.f", "--ast-json", str(dump)],
                   cwd=root, check=True, capture_output=True, timeout=600)
    found = []

    def walk(node):
        if isinstance(node, list):
            for item in node:
                walk(item)
            return
        if not isinstance(node, dict):
            return
        body = node.get("body")
        if node.get("kind") == "Instance" and isinstance(body, dict) and body.get("name") == module:
            values = tuple(sorted(
                (member["name"], member["value"]) for member in body.get("members", [])
                if isinstance(member, dict) and member.get("kind") == "Parameter" and member.get("isPort")))
            if values not in found:
                found.append(values)
        for value in node.values():
            if isinstance(value, (dict, list)):
                walk(value)

    walk(json.loads(dump.read_text()))
    dump.unlink()
    return found


# Each run is limited in CPU time, not wall-clock time, because the proofs run at a lower
# priority beside the builds of the copy, and on two cores a wall-clock limit ended a long
# proof undecided.
def cpu_used():
    usage = resource.getrusage(resource.RUSAGE_CHILDREN)
    return usage.ru_utime + usage.ru_stime


def cpu_limit(seconds):
    seconds = max(1, int(seconds))
    return lambda: resource.setrlimit(resource.RLIMIT_CPU, (seconds, seconds + 10))


def out_of_time(code):
    return code in (-signal.SIGXCPU, -signal.SIGKILL)


# modules of the design that the row's file instantiates, each one a cut point
def submodules(root, file):
    names = set()
    for source in (root / "rtl").glob("*.sv"):
        names.update(re.findall(r"^\s*module\s+(\w+)", source.read_text(), re.M))
    text = (root / file).read_text()
    return sorted(name for name in names if re.search(rf"^\s*{name}\s*(#|\w+\s*\()", text, re.M))


# type and parameters of every cut instance, without source positions
def cut_instances(path):
    lines = path.read_text().split("\n") if path.is_file() else []
    return [line.strip() for line in lines if re.match(r"\s*(cell|parameter) ", line)]


def module_files(root):
    found = {}
    for source in sorted((root / "rtl").glob("*.sv")):
        for name in re.findall(r"^\s*module\s+(\w+)", source.read_text(), re.M):
            found[name] = source
    return found


# a module's header up to the semicolon after its port list, and an empty body
def shell(path, module):
    text = re.sub(r"/\*.*?\*/", "", re.sub(r"//[^\n]*", "", path.read_text()), flags=re.S)
    start = re.search(rf"^\s*module\s+{module}\b", text, re.M).start()
    depth, opened = 0, False
    for index in range(start, len(text)):
        if text[index] == "(":
            depth, opened = depth + 1, True
        elif text[index] == ")":
            depth -= 1
        elif text[index] == ";" and depth == 0 and opened:
            return text[start:index + 1].strip() + "\nendmodule\n"
    raise RowError(f"no port list of {module} in {path}")


# the shipped file list with the named modules replaced by their shells
def shell_list(root, work, modules, name):
    files = module_files(root)
    work.mkdir(parents=True, exist_ok=True)
    swapped = {}
    for module in modules:
        target = work / f"{module}.sv"
        target.write_text(shell(files[module], module))
        swapped[str(files[module].relative_to(root))] = str(target)
    lines = [swapped.get(line.strip(), line.strip()) for line in (root / "rtl/rpe.f").read_text().split("\n")]
    listing = work / name
    listing.write_text("\n".join(line for line in lines if line) + "\n")
    return listing


# module and parameter values of every instance inside the top, in elaboration order
def child_instances(root, top, defines, files, scratch):
    dump = scratch / f"{top}.json"
    subprocess.run(["slang", "--top", top, "-q", *defines, "-f", "rtl/rpe.f", *map(str, files),
                    "--ast-json", str(dump)], cwd=root, check=True, capture_output=True, timeout=600)
    found = []

    def walk(node, inside):
        if isinstance(node, list):
            for item in node:
                walk(item, inside)
            return
        if not isinstance(node, dict):
            return
        body = node.get("body")
        if node.get("kind") == "Instance" and isinstance(body, dict):
            if inside:
                found.append((node.get("name"), body.get("name"), sorted(
                    (member["name"], member["value"]) for member in body.get("members", [])
                    if isinstance(member, dict) and member.get("kind") == "Parameter")))
                return
            if body.get("name") == top:
                walk(body, True)
                return
        for value in node.values():
            if isinstance(value, (dict, list)):
                walk(value, inside)

    walk(json.loads(dump.read_text()), False)
    dump.unlink()
    return found


# bit names of every output of the cut top, constants as themselves
def outputs(path, top):
    module = json.loads(path.read_text())["modules"][top]
    names = {}
    for name, net in sorted(module["netnames"].items(), key=lambda item: (item[1].get("hide_name", 0), item[0])):
        for offset, bit in enumerate(net["bits"]):
            if isinstance(bit, int):
                names.setdefault(bit, f"{name}[{offset}]")
    return {name: [names.get(bit, bit) for bit in port["bits"]]
            for name, port in module["ports"].items() if port["direction"] == "output"}


# cells and ports of the module that share a bit with the port
def port_readers(module, port):
    bits = {bit for bit in module["ports"][port]["bits"] if isinstance(bit, int)}
    found = [f"output {name}" for name, other in module["ports"].items()
             if name != port and bits & set(other["bits"])]
    for name, cell in module["cells"].items():
        for pin, connected in cell["connections"].items():
            if bits & set(connected):
                found.append(f"{cell['type']} {name}.{pin}")
    return found


def run(command, cwd, log, limit):
    with open(log, "w") as handle:
        code = subprocess.run(command, cwd=cwd, stdout=handle, stderr=subprocess.STDOUT,
                              preexec_fn=cpu_limit(limit)).returncode
    if code:
        print(f"{command[0]} exited with status {code} under a limit of {int(limit)} s of CPU time")
    return code == 0


def prove(root, work, top, files, defines, overrides, limit, boxes=()):
    spent = cpu_used()
    work.mkdir(parents=True, exist_ok=True)

    # product and copy read side by side, because the front end takes most of the time
    readers = []
    ports = interface_ports(module_files(root)[top], top)
    for side, name in (("gold", top), ("gate", f"{top}_mutant")):
        read_top, read_files, read_overrides, unwrap = name, list(files[side]), overrides, ""
        if ports:
            read_files.append(wrapper(work, name, ports, overrides))
            read_top, read_overrides = f"{name}_wrap --keep-hierarchy", ""
            unwrap = f"rename {name}${name}_wrap.u {name}\n"
        (work / f"{side}.ys").write_text(READ.format(
            defines=" ".join(defines), overrides=read_overrides,
            files=" ".join(str(file) for file in read_files), unwrap=unwrap,
            read_top=read_top, top=name, rtlil=work / f"{side}.il",
            boxes="".join(f" --blackboxed-module {box}" for box in boxes),
            cut="".join(f"tee -q -o {work}/{side}.cut dump {name}/t:{box}\nexpose -evert {name}/t:{box}\n"
                        f"select -assert-none t:{box}\n" for box in boxes)))
        command = ["yosys", "-q", "-l", str(work / f"{side}.log"), "-s", str(work / f"{side}.ys")]
        readers.append(subprocess.Popen(command, cwd=root, stdout=subprocess.DEVNULL,
                                        stderr=subprocess.STDOUT, preexec_fn=cpu_limit(limit)))
    codes = [reader.wait() for reader in readers]
    if any(out_of_time(code) for code in codes):
        print("yosys ran out of time reading the modules")
        return "undecided"
    if any(codes):
        print(f"yosys failed reading the modules (status {codes}), see {work}/gold.log and {work}/gate.log")
        return "undecided"
    if boxes:
        cut = cut_instances(work / "gold.cut")
        if not cut or cut != cut_instances(work / "gate.cut"):
            print(f"the instances of {' '.join(boxes)} differ between the product and the copy")
            return "undecided"
        print(f"cut at {sum(line.startswith('cell') for line in cut)} instances of {' '.join(boxes)}")

    (work / "miter.ys").write_text(MITER.format(
        gold=work / "gold.il", gate=work / "gate.il", top=top, aig=work / "miter.aig", drop=""))
    return miter_verdict(root, work, limit - (cpu_used() - spent))


# the miter of work/miter.ys built and given to dprove
def miter_verdict(root, work, limit):
    start = time.time()
    spent = cpu_used()
    aig = work / "miter.aig"
    aig.unlink(missing_ok=True)
    left = limit
    if left <= 0 or not run(["yosys", "-q", "-l", str(work / "miter.log"), "-s", str(work / "miter.ys")],
                            root, work / "miter.out", left):
        print(f"yosys failed or ran out of time building the miter, see {work}/miter.log")
        return "undecided"
    if not aig.is_file() or not aig.read_bytes().startswith(b"aig "):
        print("no miter written")
        return "undecided"
    header = aig.read_bytes().split(b"\n", 1)[0].decode()
    print(f"miter: {header} (aig M I L O A), written in {int(time.time() - start)} s")
    if header.split()[4] != "1":
        print("the miter has not exactly one output")
        return "undecided"

    left = max(60, limit - (cpu_used() - spent))
    abc = subprocess.run(["yosys-abc", "-c", f"read_aiger {aig}; print_stats; dprove"],
                         capture_output=True, text=True, preexec_fn=cpu_limit(left))
    if out_of_time(abc.returncode):
        print(f"dprove ran past {int(left)} s of CPU time")
        return "undecided"
    (work / "abc.log").write_text(abc.stdout + abc.stderr)
    print("\n".join([line for line in abc.stdout.split("\n") if line.strip()][-2:]))

    # a miter without registers goes to a combinational check, which answers in SAT terms
    if abc.returncode == 0 and re.search(r"^(Networks are equivalent\.|UNSATISFIABLE\b)", abc.stdout, re.M):
        return "proved"
    if re.search(r"^(Networks are not equivalent\.|SATISFIABLE\b)", abc.stdout, re.M):
        return "differs"
    print("dprove gave no verdict")
    return "undecided"


# The row's module with its instances cut out as in prove(), each instance read from a shell of
# its header so that interface ports are allowed. An instance input that differs between the
# copies is left out of the miter only when the instance, elaborated in the product with its own
# instances cut, has no cell or output that reads that port.
def port_cut(root, work, top, files, defines, overrides, limit, children):
    spent = cpu_used()
    work.mkdir(parents=True, exist_ok=True)
    try:
        listing = shell_list(root, work / "shells", children, "shells.f")
        gold_children = child_instances(root, top, defines, [], work)
        gate_children = child_instances(root, f"{top}_mutant", defines, files["gate"], work)
    except (RowError, subprocess.SubprocessError, OSError, ValueError, KeyError) as error:
        print(f"port cut: {error}")
        return "undecided"
    if not gold_children or gold_children != gate_children:
        print("port cut: the instances or their parameters differ between the product and the copy")
        return "undecided"

    for side, name in (("gold", top), ("gate", f"{top}_mutant")):
        cells = " ".join(f"{name}/t:{child}$*" for child in children)
        (work / f"{side}.ys").write_text(SHELL_READ.format(
            defines=" ".join(defines), overrides=overrides, list=listing,
            files=" ".join(str(file) for file in files[side]), top=name, cells=cells,
            cut=work / f"{side}.cut", json=work / f"{side}.json", rtlil=work / f"{side}.il"))
        if not run(["yosys", "-q", "-l", str(work / f"{side}.log"), "-s", str(work / f"{side}.ys")],
                   root, work / f"{side}.out", limit - (cpu_used() - spent)):
            print(f"port cut: yosys failed reading the shells, see {work}/{side}.log")
            return "undecided"
    cut = [line.replace(f"${top}_mutant.", f"${top}.") for line in cut_instances(work / "gate.cut")]
    if not cut or cut != cut_instances(work / "gold.cut"):
        print("port cut: the cut instances differ between the product and the copy")
        return "undecided"
    cells = [line.split()[2].lstrip("\\") for line in cut if line.startswith("cell")]
    types = {line.split()[2].lstrip("\\"): line.split()[1].lstrip("\\") for line in cut if line.startswith("cell")}
    print(f"port cut at {len(cells)} instances of {' '.join(children)}")

    # instance inputs whose bits differ by name or constant
    gold, gate = outputs(work / "gold.json", top), outputs(work / "gate.json", f"{top}_mutant")
    changed = sorted(name for name in set(gold) | set(gate) if gold.get(name) != gate.get(name))
    dropped = []
    modules = {}
    for name in changed:
        cell = max((cell for cell in cells if name.startswith(cell + ".")), key=len, default=None)
        if cell is None:
            print(f"port cut: output {name} differs")
            return "undecided"
        pin = name[len(cell) + 1:]
        module = types[cell].split("$", 1)[0]
        if module not in modules:
            inner = work / module
            inner.mkdir(exist_ok=True)
            try:
                inner_list = shell_list(root, inner / "shells", [child for child in children if child != module]
                                        + submodules(root, str(module_files(root)[module].relative_to(root))),
                                        "readers.f")
            except (RowError, KeyError) as error:
                print(f"port cut: {error}")
                return "undecided"
            (inner / "readers.ys").write_text(READERS.format(
                defines=" ".join(defines), overrides=overrides, list=inner_list, top=top,
                json=inner / "readers.json"))
            if not run(["yosys", "-q", "-l", str(inner / "readers.log"), "-s", str(inner / "readers.ys")],
                       root, inner / "readers.out", limit - (cpu_used() - spent)):
                print(f"port cut: yosys failed reading {module}, see {inner}/readers.log")
                return "undecided"
            modules[module] = json.loads((inner / "readers.json").read_text())["modules"]
        found = port_readers(modules[module][types[cell]], pin) if types[cell] in modules[module] else ["no module"]
        if found:
            print(f"port cut: {name} differs and {types[cell]} reads it ({found[0]})")
            return "undecided"
        print(f"port cut: {name} differs, and no cell or output of {types[cell]} reads it")
        dropped.append(name)

    drop = "".join(f"delete -output {top}/{name} {top}_mutant/{name}\n" for name in dropped)
    (work / "miter.ys").write_text(MITER.format(
        gold=work / "gold.il", gate=work / "gate.il", top=top, aig=work / "miter.aig", drop=drop))
    verdict = miter_verdict(root, work, limit - (cpu_used() - spent))
    return "proved" if verdict == "proved" else "undecided"


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("table", type=pathlib.Path)
    parser.add_argument("id")
    parser.add_argument("config", choices=sorted(CONFIGS))
    parser.add_argument("--work", type=pathlib.Path, required=True)
    parser.add_argument("--cpu-limit", type=int, default=1800,
                        help="CPU seconds for the row at this configuration")
    args = parser.parse_args()
    root = HERE.parent.parent
    work = args.work.resolve() / f"{args.id}.{args.config}"
    work.mkdir(parents=True, exist_ok=True)
    start = time.time()

    def finish(result, note):
        print(note)
        print(f"CPU time {int(cpu_used())} s")
        print(f"RESULT {result} {args.config} {int(time.time() - start)}")
        return 0 if result == "proved" else 1

    try:
        rows = [row for row in read_table(args.table, root, [args.id]) if row["selected"]]
        module, line = plant(root, rows[0], work / "gate.sv")
    except RowError as error:
        return finish("undecided", f"error: {error}")
    print(f"{args.id}: {rows[0]['file']}:{line} planted as {rows[0]['new']!r} in {module}_mutant")

    defines = CONFIGS[args.config]
    top = module
    files = {"gold": [], "gate": [work / "gate.sv"]}
    try:
        sets = instance_parameters(root, module, defines, work)
    except (subprocess.SubprocessError, OSError, ValueError) as error:
        return finish("undecided", f"instances of {module} not found: {error}")
    if not sets:
        return finish("undecided", f"no instance of {module} in rpe_top")

    # every distinct parameter set is one miter, and the row stands only when all are proved
    boxes = submodules(root, rows[0]["file"])
    verdicts = []
    for number, values in enumerate(sets):
        overrides = " ".join(f"-G {name}={value}" for name, value in values)
        print(f"instance parameters {number}: {overrides or 'none'}")
        verdict = "undecided"
        if boxes:
            verdict = prove(root, work / f"set{number}.cut", top, files, defines, overrides,
                            args.cpu_limit - cpu_used(), boxes)
            print(f"cut miter: {verdict}")
        if boxes and verdict != "proved":
            verdict = port_cut(root, work / f"set{number}.ports", top, files, defines, overrides,
                               args.cpu_limit - cpu_used(), boxes)
            print(f"port cut miter: {verdict}")
        if verdict != "proved":
            verdict = prove(root, work / f"set{number}", top, files, defines, overrides,
                            args.cpu_limit - cpu_used())
        verdicts.append(verdict)
    if "differs" in verdicts:
        return finish("differs", "a parameter set differs")
    if all(verdict == "proved" for verdict in verdicts):
        return finish("proved", f"{len(verdicts)} parameter sets proved")
    return finish("undecided", "a parameter set is undecided")


if __name__ == "__main__":
    sys.exit(main())
