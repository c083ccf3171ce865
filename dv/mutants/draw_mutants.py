#!/usr/bin/env python3
import argparse
import fnmatch
import hashlib
import pathlib
import re
import subprocess
import sys
import tempfile

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parent))
import switch_rows  # noqa: E402

ROOT = pathlib.Path(__file__).resolve().parents[2]
HEADER = (
    "# Deliberate test bugs. run_mutants.sh plants each one in a copy under build/mutants "
    "to check that its test fails, or, for a row whose test is equiv, proves with yosys and ABC that the "
    "fault cannot change an output. They are never applied to rtl/.\n"
)
COLUMNS = ["id", "file", "line", "old", "new", "test"]

CONTROL = re.compile(
    r"valid|ready|enable|_en\b|\ben_|wr_en|rd_en|state|count|cnt|ptr|pointer|exc|"
    r"running|busy|pending|active|commit|epoch|admit|advance|drop|trunc|hold|full|"
    r"empty|stall|sop|eop|req|ack|grant|done|idle|drain|credit|level|push|pop|hit|"
    r"sticky|kept|belongs|close|open|depart|wait"
)
SKIP_START = re.compile(
    r"^(logic|wire|reg|bit|int|input|output|inout|localparam|parameter|typedef|"
    r"module|endmodule|import|function|endfunction|task|endtask|for|generate|"
    r"endgenerate|genvar|assert|assume|cover|property|endproperty|sequence|bind|"
    r"interface|endinterface|modport|end|begin|default|always|initial|case|"
    r"unique|priority|endcase|return|`)\b|^[`)$]"
)

# fixed operator list: name, pattern, replacement
OPERATORS = [
    ("eq_to_ne", re.compile(r"(?<![=!<>])==(?!=)"), "!="),
    ("ne_to_eq", re.compile(r"!=(?!=)"), "=="),
    ("lt_to_le", re.compile(r"(?<![<])<(?![<=])"), "<="),
    ("le_to_lt", re.compile(r"<=(?!=)"), "<"),
    ("gt_to_ge", re.compile(r"(?<![->])>(?![>=])"), ">="),
    ("ge_to_gt", re.compile(r"(?<![>])>="), ">"),
    ("add_to_sub", re.compile(r"(?<![+])\+(?![+:])"), "-"),
    ("sub_to_add", re.compile(r"(?<=\s)-(?=\s)"), "+"),
    ("land_to_lor", re.compile(r"&&"), "||"),
    ("lor_to_land", re.compile(r"\|\|"), "&&"),
    ("and_to_or", re.compile(r"(?<=\s)&(?=\s)"), "|"),
    ("or_to_and", re.compile(r"(?<=\s)\|(?=\s)"), "&"),
    ("xor_to_or", re.compile(r"(?<=\s)\^(?=\s)"), "|"),
    ("shift_right_to_left", re.compile(r"(?<![>])>>(?![>=])"), "<<"),
    ("shift_left_to_right", re.compile(r"(?<![<])<<(?![<=])"), ">>"),
    ("one_to_zero", re.compile(r"1'b1|'1\b|(?<![\w'.])1(?![\w'.])"), None),
    ("zero_to_one", re.compile(r"1'b0|'0\b"), None),
    ("index_off_by_one", re.compile(r"(?<=\w)\[(\d+)\]"), None),
    ("drop_not", re.compile(r"!(?!=)"), ""),
    ("invert_condition", None, None),
]


def strip_comment(text):
    return text.split("//", 1)[0].rstrip()


# the part of a line that may be mutated, or None
def expression_span(code):
    stripped = code.strip()
    if not stripped or SKIP_START.search(stripped) or "$" in stripped:
        return None
    if re.search(r"\bbegin\s*:", code):
        return None
    condition = re.match(r"\s*(?:end\s+)?(?:else\s+)?if\s*\(", code)
    if condition:
        return condition.end(), len(code)
    assign = re.match(r"\s*assign\s+[^=]*?(?<![=!<>])=(?!=)", code)
    if assign:
        return assign.end(), len(code)
    nonblocking = re.match(r"\s*[\w.\[\]:+\-]+\s*<=", code)
    if nonblocking and code.rstrip().endswith(";"):
        return nonblocking.end(), len(code)
    blocking = re.match(r"\s*[\w.\[\]:+\-*]+\s*(?<![=!<>])=(?!=)", code)
    if blocking and code.rstrip().endswith(";"):
        return blocking.end(), len(code)
    if re.match(r"\s*(&&|\|\||&|\||\?|:)\s", code):
        return 0, len(code)
    return None


# a line that sets control state, or a condition that steers it
def is_control(code):
    start, _ = expression_span(code)
    target = code[start:] if re.match(r"\s*(?:end\s+)?(?:else\s+)?if\b", code) else code[:start]
    if start == 0:
        target = code
    return bool(CONTROL.search(target))


def bracket_mask(code):
    depth = 0
    inside = []
    for char in code:
        if char == "[":
            depth += 1
        inside.append(depth > 0)
        if char == "]":
            depth = max(depth - 1, 0)
    return inside


# every (operator, new line) that one operator makes from the line
def faults(code):
    span = expression_span(code)
    if span is None:
        return []
    start, end = span
    inside = bracket_mask(code)
    found = []
    for name, pattern, replacement in OPERATORS:
        if name == "invert_condition":
            match = re.match(r"(\s*(?:end\s+)?(?:else\s+)?if\s*)\((.*)\)(\s*begin)?\s*$", code)
            if match:
                found.append((name, f"{match.group(1)}(!({match.group(2)})){match.group(3) or ''}"))
            continue
        for match in pattern.finditer(code, start, end):
            if name != "index_off_by_one" and inside[match.start()]:
                continue
            if name == "index_off_by_one":
                index = int(match.group(1))
                text = f"[{index + 1 if index == 0 else index - 1}]"
            elif name == "one_to_zero":
                text = {"1'b1": "1'b0", "'1": "'0"}.get(match.group(0), "0")
            elif name == "zero_to_one":
                text = {"1'b0": "1'b1", "'0": "'1"}[match.group(0)]
            else:
                text = replacement
            found.append((name, code[: match.start()] + text + code[match.end():]))
    return [fault for fault in found if switches(code, fault[1])]


# only faults that the mutant run can plant behind its row switch
def switches(code, mutated):
    try:
        switch_rows.switch(1, code.strip(), mutated.strip())
    except switch_rows.RowError:
        return False
    return True


def excluded_files():
    names = {"rpe_pkg.sv"}
    checkers = ROOT / "rtl" / "rpe_checkers.f"
    if checkers.exists():
        for line in checkers.read_text().splitlines():
            if line.strip() and not line.lstrip().startswith(("//", "#", "-", "+")):
                names.add(pathlib.Path(line.strip()).name)
    return names


def rtl_units():
    skip = excluded_files()
    for path in sorted((ROOT / "rtl").glob("*.sv")):
        text = path.read_text()
        if path.name in skip or path.name.endswith("_if.sv") or "checker" in path.name:
            continue
        if re.search(r"^\s*(interface|package)\b", text, re.M) or re.search(r"^\s*bind\b", text, re.M):
            continue
        yield path


def read_table(table):
    rows = []
    if table.exists():
        for line in table.read_text().splitlines():
            if not line.strip() or line.startswith("#") or line.split("\t")[0] == "id":
                continue
            fields = line.split("\t")
            rows.append(dict(zip(COLUMNS, fields + [""] * (len(COLUMNS) - len(fields)))))
    return rows


# line numbers of a file that differ from its text at a git revision
def added_lines(relative, revision):
    result = subprocess.run(
        ["git", "-C", str(ROOT), "diff", "-U0", revision, "--", relative],
        capture_output=True,
        text=True,
        check=True,
    )
    numbers = set()
    for hunk in re.finditer(r"^@@ -\S+ \+(\d+)(?:,(\d+))? @@", result.stdout, re.M):
        start, length = int(hunk.group(1)), int(hunk.group(2) or 1)
        numbers.update(range(start, start + length))
    return numbers


def random_source(seed, path):
    with open(path, "wb") as handle:
        for block in range(1 << 14):
            handle.write(hashlib.sha256(f"{seed}:{block}".encode()).digest())


def shuffle(items, source):
    if not items:
        return []
    result = subprocess.run(
        ["shuf", f"--random-source={source}"],
        input="\n".join(items) + "\n",
        capture_output=True,
        text=True,
        check=True,
    )
    return result.stdout.split()


def pick(seed, key, choices):
    digest = hashlib.sha256(f"{seed}:{key}".encode()).digest()
    return choices[int.from_bytes(digest[:4], "big") % len(choices)]


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--count", type=int, default=30)
    parser.add_argument("--seed", default="rpe-mutants-1")
    parser.add_argument("--table", type=pathlib.Path, default=ROOT / "dv/mutants/mutants.tsv")
    parser.add_argument("--min-units", type=int, default=11)
    parser.add_argument("--dry-run", action="store_true")
    parser.add_argument("--units", nargs="*", default=[],
                        help="file name patterns of the units that get new rows (all units by default)")
    parser.add_argument("--added-since", metavar="REVISION",
                        help="draw only lines that differ from this git revision")
    parser.add_argument("--grep", metavar="PATTERN",
                        help="draw only lines whose code matches this regular expression")
    args = parser.parse_args()

    units = list(rtl_units())
    if len(units) < args.min_units:
        sys.exit(f"error: {len(units)} rtl units, at least {args.min_units} are needed before a draw")
    if args.units:
        units = [path for path in units if any(fnmatch.fnmatch(path.name, pattern) for pattern in args.units)]
        if not units:
            sys.exit(f"error: no rtl unit matches {' '.join(args.units)}")

    rows = read_table(args.table)
    taken = {(row["file"], row["line"]) for row in rows}
    control, data = [], []
    lines = {}
    for path in units:
        relative = path.relative_to(ROOT).as_posix()
        fresh = added_lines(relative, args.added_since) if args.added_since else None
        reset_depth = 0
        for number, text in enumerate(path.read_text().splitlines(), 1):
            code = strip_comment(text)

            # reset branches and the reset test itself are left alone
            if re.search(r"\bif\s*\(\s*!\s*rst_n\s*\)", code):
                reset_depth = 1 if re.search(r"\bbegin\b", code) else -1
                continue
            if reset_depth:
                if reset_depth < 0:
                    reset_depth = 0
                    continue
                # an else that closes the reset branch opens the branch that runs out of reset
                if reset_depth == 1 and re.match(r"\s*end\s+else\b", code):
                    reset_depth = 0
                else:
                    reset_depth += len(re.findall(r"\bbegin\b", code)) - len(re.findall(r"\bend\b", code))
                    if reset_depth <= 0:
                        reset_depth = 0
                    continue

            if "\t" in text or (relative, str(number)) in taken:
                continue
            if fresh is not None and number not in fresh:
                continue
            if args.grep and not re.search(args.grep, code):
                continue
            if not faults(code):
                continue
            key = f"{relative}:{number}"
            lines[key] = code
            (control if is_control(code) else data).append(key)

    with tempfile.TemporaryDirectory() as scratch:
        source = pathlib.Path(scratch) / "random"
        random_source(args.seed, source)
        control = shuffle(control, source)
        data = shuffle(data, source)

    half = args.count // 2
    chosen = control[:half] + data[: args.count - half]
    if len(chosen) < args.count:
        rest = control[half:] + data[args.count - half:]
        chosen += rest[: args.count - len(chosen)]

    if len(chosen) < args.count:
        sys.exit(f"error: {len(chosen)} lines to draw from, {args.count} rows asked for")

    number = max([int(row["id"].lstrip("m")) for row in rows if row["id"].lstrip("m").isdigit()] + [0])
    new_rows = []
    for key in chosen:
        relative, line = key.rsplit(":", 1)
        code = lines[key]
        operator, mutated = pick(args.seed, key, faults(code))
        number += 1
        new_rows.append([f"m{number:03d}", relative, line, code.strip(), mutated.strip(), ""])

    output = "".join("\t".join(row) + "\n" for row in new_rows)
    if args.dry_run:
        sys.stdout.write(output)
        return 0
    if not args.table.exists():
        args.table.write_text(HEADER + "\t".join(COLUMNS) + "\n")
    with open(args.table, "a") as handle:
        handle.write(output)
    control_count = sum(1 for key in chosen if is_control(lines[key]))
    print(f"{len(new_rows)} rows added to {args.table}, {control_count} in control logic")
    return 0


if __name__ == "__main__":
    sys.exit(main())
