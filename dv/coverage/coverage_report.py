#!/usr/bin/env python3
import argparse
import pathlib
import re
import subprocess
import sys

RECORD = re.compile(r"^C '(.*)' (\d+)\s*$")
SUMMARY_LINE = re.compile(r"^\s+(line|branch|user)\s*:\s*[0-9.]+%\s*\(\s*(\d+)/\s*(\d+)\)\s*$")
LABEL = re.compile(r"^\s*(\w+)\s*:\s*(?:cover\b.*)?$")
COVER_TEXT = re.compile(r"cover\s+property\s*\((.*?)\)\s*;")
MODULE = re.compile(r"^\s*module\s+\w+", re.MULTILINE)
PROCEDURAL = re.compile(r"\balways(_ff|_comb|_latch)?\b")
COMMENT = re.compile(r"//[^\n]*|/\*.*?\*/", re.DOTALL)
DISABLE = re.compile(r"^@\(\s*posedge\s+\w+\s*\)\s*(?:disable\s+iff\s*\([^)]*\)\s*)?")
BUILDS = ("400g", "800g")


class ReportError(Exception):
    pass


def parse_key(text):
    fields = {}
    for item in text.split("\x01"):
        if not item:
            continue
        if "\x02" not in item:
            raise ReportError(f"unparsed coverage key field {item!r}")
        name, value = item.split("\x02", 1)
        fields[name] = value
    for name in ("f", "l", "t", "page"):
        if name not in fields:
            raise ReportError(f"coverage key without {name}: {text!r}")
    return fields


def read_data(path):
    points = []
    lines = path.read_text(errors="replace").splitlines()
    if not lines or not lines[0].startswith("# SystemC::Coverage"):
        raise ReportError(f"{path} is not a coverage data file")
    for number, line in enumerate(lines[1:], 2):
        if not line.strip():
            continue
        match = RECORD.match(line)
        if not match:
            raise ReportError(f"{path}:{number}: unparsed line")
        points.append((parse_key(match.group(1)), int(match.group(2))))
    return points


def write_data(path, points):
    with path.open("w") as out:
        out.write("# SystemC::Coverage-3\n")
        for fields, count in points:
            key = "".join(f"\x01{name}\x02{value}" for name, value in fields.items())
            out.write(f"C '{key}' {count}\n")


def relative(path, root):
    try:
        return str(pathlib.Path(path).resolve().relative_to(root))
    except ValueError:
        return path


def merge_sources(points, root):
    # hierarchy and parameter suffix are dropped, so that every instance in the
    # top-level and unit testbenches adds into one point per source location
    merged = {}
    for fields, count in points:
        fields = dict(fields)
        fields["f"] = relative(fields["f"], root)
        if fields["t"] != "covergroup":
            stem = pathlib.Path(fields["f"]).stem
            fields["page"] = fields["page"].split("/", 1)[0] + "/" + stem
            fields["h"] = stem
        key = (fields["f"], int(fields["l"]), fields.get("n", ""), fields["t"], fields.get("o", ""),
               fields.get("h", ""))
        if key in merged:
            merged[key][1] += count
        else:
            merged[key] = [fields, count]
    return [(fields, count) for _, (fields, count) in sorted(merged.items())]


def read_exclusions(path, build):
    exclusions = []
    errors = []
    for number, line in enumerate(path.read_text().splitlines(), 1):
        text = line.split("#", 1)[0].strip()
        if not text:
            continue
        first = text.split(None, 1)[0]
        if first in BUILDS:
            if first != build:
                continue
            text = text.split(None, 1)[1] if len(text.split(None, 1)) > 1 else ""
        fields = text.split(None, 2)
        if len(fields) < 3 or ":" not in fields[0]:
            errors.append(f"{path}:{number}: expected <file>:<line> <kind> <reason>")
            continue
        file_name, line_number = fields[0].rsplit(":", 1)
        if not line_number.isdigit():
            errors.append(f"{path}:{number}: bad line number {line_number}")
            continue
        exclusions.append((file_name, line_number, fields[1], fields[2], number))
    if errors:
        raise ReportError("\n".join(errors))
    return exclusions


def apply_exclusions(points, exclusions, path, files):
    kept = []
    used = set()
    errors = []
    if files is not None:
        exclusions = [exclusion for exclusion in exclusions if exclusion[0] in files]
    for fields, count in points:
        match = None
        for exclusion in exclusions:
            file_name, line_number, kind, _, _ = exclusion
            if (fields["f"] == file_name and fields["l"] == line_number and fields.get("o") == kind
                    and fields["t"] in ("line", "branch")):
                match = exclusion
        if match is None:
            kept.append((fields, count))
            continue
        used.add(match)
        if count:
            errors.append(f"{path}:{match[4]}: excluded {match[0]}:{match[1]} {match[2]} was hit {count} times")
    for exclusion in exclusions:
        if exclusion not in used:
            errors.append(f"{path}:{exclusion[4]}: no {exclusion[2]} point at {exclusion[0]}:{exclusion[1]}")
    if errors:
        raise ReportError("\n".join(errors))
    return kept, len(used)


def tool_report(data_path):
    result = subprocess.run(["verilator_coverage", "--report", "summary,hier", str(data_path)],
                            capture_output=True, text=True)
    if result.returncode != 0:
        raise ReportError(f"verilator_coverage --report failed\n{result.stderr}")
    total = {}
    units = {}
    section = None
    unit = None
    for line in result.stdout.splitlines():
        if line.startswith("Coverage Summary:"):
            section = "total"
            continue
        if line.startswith("Hierarchy Coverage Summary:"):
            section = "hier"
            continue
        if line.startswith("Design Unit Coverage Summary:"):
            section = "unit"
            continue
        match = SUMMARY_LINE.match(line)
        if section == "unit" and not match and line.startswith("  ") and not line.startswith("    "):
            unit = line.strip()
            units[unit] = {}
        elif match and section == "total":
            total[match.group(1)] = (int(match.group(2)), int(match.group(3)))
        elif match and section == "unit":
            if unit is None:
                raise ReportError(f"design unit figure without a unit: {line!r}")
            units[unit][match.group(1)] = (int(match.group(2)), int(match.group(3)))
    if "line" not in total or "branch" not in total:
        raise ReportError("verilator_coverage printed no line or branch total\n" + result.stdout)
    if not units:
        raise ReportError("verilator_coverage printed no design unit figures\n" + result.stdout)
    return total, units


def percent(hit, total):
    return 100.0 * hit / total if total else 100.0


def format_figure(pair):
    return f"{pair[0]:6}/{pair[1]:<6} {percent(*pair):6.1f}%"


def cover_name(source, line_number):
    lines = source[line_number - 2:line_number]
    text = " ".join(line.strip() for line in source[line_number - 1:line_number + 2])
    name = ""
    for line in reversed(lines):
        match = LABEL.match(line)
        if match:
            name = match.group(1)
            break
    match = COVER_TEXT.search(text)
    expression = DISABLE.sub("", match.group(1)).strip() if match else text
    return name, expression


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--data", type=pathlib.Path, required=True)
    parser.add_argument("--exclusions", type=pathlib.Path, required=True)
    parser.add_argument("--out", type=pathlib.Path, required=True)
    parser.add_argument("--root", type=pathlib.Path, default=pathlib.Path.cwd())
    parser.add_argument("--target", type=float, default=90.0)
    parser.add_argument("--unit-target", type=float, default=80.0)
    parser.add_argument("--build", choices=BUILDS, default="400g")
    parser.add_argument("--files", nargs="+")
    parser.add_argument("--list-missed", action="store_true")
    parser.add_argument("--covers-reported-only", action="store_true")
    args = parser.parse_args()
    root = args.root.resolve()
    selected = set(args.files) if args.files else None

    try:
        points = merge_sources(read_data(args.data), root)
        exclusions = read_exclusions(args.exclusions, args.build)
        if selected is not None:
            absent = sorted(name for name in selected if not (root / name).is_file())
            if absent:
                raise ReportError(f"listed files not found: {', '.join(absent)}")

        # rtl only, the bound checkers and the testbench left out
        design = [(fields, count) for fields, count in points
                  if fields["t"] in ("line", "branch") and fields["f"].startswith("rtl/")
                  and not fields["f"].endswith("_checker.sv")
                  and (selected is None or fields["f"] in selected)]
        covers = [(fields, count) for fields, count in points if fields["t"] == "user"]
        bins = [(fields, count) for fields, count in points if fields["t"] == "covergroup"]
        if not design:
            raise ReportError(f"{args.data} holds no rtl/ line or branch points")
        design, excluded = apply_exclusions(design, exclusions, args.exclusions, selected)

        rtl_data = args.out / "rtl.dat"
        write_data(rtl_data, design)
        total, units = tool_report(rtl_data)
        annotated = args.out / "annotated"
        subprocess.run(["verilator_coverage", "--annotate", str(annotated), "--annotate-points",
                        str(rtl_data)], capture_output=True, text=True, check=True)
    except (ReportError, OSError, subprocess.CalledProcessError) as error:
        print(f"coverage: error: {error}")
        return 2

    # design units to files
    unit_files = {}
    for fields, _ in design:
        unit_files.setdefault(fields["page"].split("/", 1)[-1], set()).add(fields["f"])
    rows = []
    sums = {"line": [0, 0], "branch": [0, 0]}
    for unit, figures in units.items():
        files = sorted(unit_files.get(unit, []))
        if len(files) != 1:
            print(f"coverage: error: design unit {unit} maps to files {files}")
            return 2
        line = figures.get("line", (0, 0))
        branch = figures.get("branch", (0, 0))
        for kind, figure in (("line", line), ("branch", branch)):
            sums[kind][0] += figure[0]
            sums[kind][1] += figure[1]
        rows.append((files[0], line, branch))
    for kind in ("line", "branch"):
        if tuple(sums[kind]) != total[kind]:
            print(f"coverage: error: {kind} figures of the design units add to {sums[kind]}, total {total[kind]}")
            return 2

    print("")
    print(f"{'file':36} {'lines':>21} {'branches':>21}")
    for file_name, line, branch in sorted(rows):
        print(f"{file_name:36} {format_figure(line)} {format_figure(branch)}")
    line_percent = percent(*total["line"])
    branch_percent = percent(*total["branch"])
    total_name = "total rtl/" if selected is None else f"total of {len(selected)} listed files"
    print(f"{total_name:36} {format_figure(total['line'])} {format_figure(total['branch'])}")
    low_units = [file_name for file_name, line, branch in sorted(rows)
                 if percent(*line) < args.unit_target or percent(*branch) < args.unit_target]
    # a module that no testbench elaborates has no points at all, which is told
    # apart from a module of instances and assignments by its procedural code
    measured = {file_name for file_name, _, _ in rows}
    unmeasured = []
    for path in sorted((root / "rtl").glob("*.sv")):
        file_name = str(path.relative_to(root))
        if file_name in measured or file_name.endswith("_checker.sv"):
            continue
        if selected is not None and file_name not in selected:
            continue
        code = COMMENT.sub("", path.read_text())
        if MODULE.search(code) and PROCEDURAL.search(code):
            unmeasured.append(file_name)
            print(f"{file_name:36} {'not elaborated by any testbench':>43}")
        elif MODULE.search(code):
            print(f"{file_name:36} {'no line or branch points':>43}")
    print(f"{excluded} points excluded by {args.exclusions}, checkers and testbench not counted")
    print(f"annotated sources in {annotated}")
    if args.list_missed:
        print("")
        print("points never hit")
        missed = sorted((fields["f"], int(fields["l"]), fields["t"], fields.get("o", ""))
                        for fields, count in design if count == 0)
        for file_name, line_number, kind, name in missed:
            print(f"  {file_name}:{line_number} {kind} {name}")
        if not missed:
            print("  none")

    print("")
    print("cover points")
    missed_covers = []
    sources = {}
    for fields, count in sorted(covers, key=lambda item: (item[0]["f"], int(item[0]["l"]))):
        file_name = fields["f"]
        if file_name not in sources:
            path = root / file_name
            sources[file_name] = path.read_text().splitlines() if path.exists() else []
        name, expression = cover_name(sources[file_name], int(fields["l"]))
        where = f"{file_name}:{fields['l']}"
        print(f"  {count:10}  {where:34} {name:18} {expression}")
        if count == 0:
            missed_covers.append(f"{where} {name}".strip())
    if not covers:
        print("  none found")
    print("")

    # covergroup bins, by group and item
    print("covergroup bins")
    missed_bins = []
    groups = {}
    for fields, count in bins:
        group, _, name = fields["h"].partition(".")
        hit, total = groups.get(group, (0, 0))
        groups[group] = (hit + (count > 0), total + 1)
        if count == 0:
            missed_bins.append(fields["h"])
    for group, (hit, total) in sorted(groups.items()):
        print(f"  {group:24} {hit:5}/{total:<5} bins hit")
    if not bins:
        print("  none found")
    for name in sorted(missed_bins):
        print(f"  never hit: {name}")
    print("")

    misses = []
    if line_percent < args.target:
        misses.append(f"lines {line_percent:.1f}%")
    if branch_percent < args.target:
        misses.append(f"branches {branch_percent:.1f}%")
    if low_units:
        misses.append(f"{len(low_units)} files under {args.unit_target:g}% ({', '.join(low_units)})")
    if not bins:
        misses.append("no covergroup bins in the data")
    if unmeasured:
        misses.append(f"{len(unmeasured)} modules not elaborated ({', '.join(unmeasured)})")
    cover_misses = []
    if missed_bins:
        cover_misses.append(f"{len(missed_bins)} covergroup bins never hit")
    if missed_covers:
        cover_misses.append(f"{len(missed_covers)} cover points never hit ({', '.join(missed_covers)})")
    # the 800GbE report runs only a subset of the tests, so its bins are shown but not judged
    if args.covers_reported_only:
        for miss in cover_misses:
            print(f"coverage: not judged, {miss}")
        target = (f"{args.target:g}% of lines and of branches over the listed files, "
                  f"{args.unit_target:g}% in every one, and every one with procedural code elaborated")
    else:
        misses += cover_misses
        target = (f"{args.target:g}% of lines and of branches in total, {args.unit_target:g}% in every "
                  "file, every module elaborated, and every cover point and covergroup bin hit")
    if misses:
        print(f"coverage: target MISSED, {'; '.join(misses)}")
        print(f"coverage: the target is {target}")
        return 1
    if args.covers_reported_only:
        print(f"coverage: target met, lines {line_percent:.1f}%, branches {branch_percent:.1f}%, "
              f"every listed file at {args.unit_target:g}% or more")
        return 0
    print(f"coverage: target met, lines {line_percent:.1f}%, branches {branch_percent:.1f}%, "
          f"every file at {args.unit_target:g}% or more, every cover point and bin hit")
    return 0


if __name__ == "__main__":
    sys.exit(main())
