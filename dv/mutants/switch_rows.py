#!/usr/bin/env python3
import argparse
import pathlib
import re
import shutil
import subprocess
import sys
import tempfile

HERE = pathlib.Path(__file__).resolve().parent
COLUMNS = ["id", "file", "line", "old", "new", "test"]
PACKAGE = "rtl/rpe_mutant_pkg.sv"
SLANG = ["slang", "--top", "rpe_top", "-f", "rtl/rpe.f", "-f", "rtl/rpe_checkers.f"]
BUILDS = {"400GbE": [], "800GbE": ["-DRPE_CONFIG_800G"]}

TOKEN = re.compile(
    r"\s*("
    r"\d*'[sS]?[bBoOdDhH]\s*[0-9a-fA-FxXzZ_?]+|'[01xXzZ](?![\w'])|\d[\d_]*(?:\.\d+)?"
    r"|\$?[A-Za-z_][\w$]*|\"(?:\\.|[^\"])*\""
    r"|<<<=|>>>=|===|!==|==\?|!=\?|<<<|>>>|<<=|>>=|<->|->|::|==|!=|<=|>=|&&|\|\||<<|>>|\*\*"
    r"|\+:|-:|\+\+|--|\+=|-=|\*=|/=|\|=|&=|\^=|~&|~\||~\^|\^~"
    r"|[-+*/%&|^~!<>=?:;,.()\[\]{}'#@])"
)
OPEN = {"(": ")", "[": "]", "{": "}"}
CLOSE = {")", "]", "}"}
GLUE = {".", "::", "'"}
UNARY = {"!", "~", "-", "+", "&", "|", "^", "~&", "~|", "~^", "^~"}
ASSIGN = {"=", "<=", "+=", "-=", "*=", "/=", "|=", "&=", "^=", "<<=", ">>=", "<<<=", ">>>="}
KEYWORDS = {
    "if", "else", "begin", "end", "case", "casez", "casex", "endcase", "unique", "priority",
    "assign", "for", "foreach", "while", "default", "return", "logic", "wire", "bit", "int",
    "localparam", "parameter", "always", "always_ff", "always_comb", "initial", "module",
}


class RowError(Exception):
    pass


def tokenize(code):
    tokens, position = [], 0
    while code[position:].strip():
        match = TOKEN.match(code, position)
        if not match:
            raise RowError(f"cannot read {code[position:].strip()!r}")
        tokens.append((match.group(1), match.start(1), match.end(1)))
        position = match.end()
    return tokens


def is_operand(text):
    return text not in KEYWORDS and bool(re.match(r"[\w$\"']", text)) and text not in GLUE


# opener and closer of every group, unmatched ones stay as boundaries
def pairs(texts):
    stack, match = [], {}
    for index, text in enumerate(texts):
        if text in OPEN:
            stack.append(index)
        elif text in CLOSE and stack and OPEN[texts[stack[-1]]] == text:
            opener = stack.pop()
            match[opener], match[index] = index, opener
        elif text in CLOSE:
            stack = []
    return match


def pieces(texts, match, start, end):
    # comma pieces, ternary parts and operand chains between start and end, one level
    found, items, index = [], [], start
    while index < end:
        items.append(index)
        index = match[index] + 1 if index in match and match[index] > index else index + 1
    commas = [i for i in items if texts[i] in (",", ";")]
    bounds = [start - 1] + commas + [end]
    for left, right in zip(bounds, bounds[1:]):
        found.append((left + 1, right))
        inner = [i for i in items if left < i < right]
        question = [i for i in inner if texts[i] == "?"]
        if question:
            depth, colon = 0, None
            for i in inner:
                if texts[i] == "?":
                    depth += 1
                elif texts[i] == ":":
                    depth -= 1
                    if depth == 0:
                        colon = i
                        break
            if colon is not None:
                found += [(left + 1, question[0]), (question[0] + 1, colon), (colon + 1, right)]
        chain = None
        for i in inner + [right]:
            last = match.get(i, i) if i in match and match[i] > i else i
            if i < right and (is_operand(texts[i]) or texts[i] in GLUE or texts[i] in OPEN):
                chain = (chain[0] if chain else i, last + 1)
            elif chain:
                found.append(chain)
                chain = None
    return found


# nothing left of an assignment switches, a changed target takes the statement form
def candidates(texts):
    match = pairs(texts)
    target, depth = 0, 0
    for index, text in enumerate(texts):
        depth += text in OPEN
        depth -= text in CLOSE
        if depth == 0 and text in ASSIGN:
            target = index + 1
            end = len(texts) - 1 if texts[-1] == ";" else len(texts)
            break
    found = pieces(texts, match, target, end) if target else pieces(texts, match, 0, len(texts))
    for opener, closer in match.items():
        if target <= opener < closer:
            if texts[opener] == "[" and any(texts[i] in (":", "+:", "-:") for i in range(opener + 1, closer)):
                continue
            found += pieces(texts, match, opener + 1, closer)
    return found


def expression(texts):
    if not texts or texts[0] in GLUE or not (is_operand(texts[0]) or texts[0] in UNARY or texts[0] in OPEN):
        return False
    if not (is_operand(texts[-1]) or texts[-1] in CLOSE):
        return False
    depth, question = 0, 0
    for text in texts:
        depth += text in OPEN
        depth -= text in CLOSE
        if depth < 0 or text in KEYWORDS:
            return False
        if depth == 0:
            if text in (",", ";", "#", "@") or (text in ASSIGN and text != "<="):
                return False
            question += (text == "?") - (text == ":")
            if question < 0:
                return False
    return depth == 0 and question == 0


def switch(number, old_code, new_code):
    old, new = tokenize(old_code), tokenize(new_code)
    old_texts, new_texts = [t[0] for t in old], [t[0] for t in new]
    prefix = 0
    while prefix < min(len(old), len(new)) and old_texts[prefix] == new_texts[prefix]:
        prefix += 1
    suffix = 0
    while (suffix < min(len(old), len(new)) - prefix
           and old_texts[-1 - suffix] == new_texts[-1 - suffix]):
        suffix += 1
    if prefix == len(old) == len(new):
        raise RowError("old and new are the same")
    shift = len(new) - len(old)
    select = f"rpe_mutant_pkg::row == 32'd{number}"
    best = None
    for start, end in set(candidates(old_texts)):
        if start > prefix or end < len(old) - suffix or end <= start:
            continue
        if start > 0 and old_texts[start - 1] in GLUE or end < len(old) and old_texts[end] in GLUE | {"[", "("}:
            continue
        if not (expression(old_texts[start:end]) and expression(new_texts[start:end + shift])):
            continue
        if best is None or end - start < best[1] - best[0]:
            best = (start, end)
    if best:
        start, end = best
        old_part = old_code[old[start][1]:old[end - 1][2]]
        new_part = new_code[new[start][1]:new[end + shift - 1][2]]
        return (old_code[:old[start][1]] + f"(({select}) ? ({new_part}) : ({old_part}))"
                + old_code[old[end - 1][2]:])
    # one whole procedural statement
    for texts in (old_texts, new_texts):
        depth, assigned = 0, False
        for text in texts[:-1]:
            depth += text in OPEN
            depth -= text in CLOSE
            assigned |= depth == 0 and text in ASSIGN
            if depth == 0 and (text == ";" or text in (",", "?", ":") and not assigned):
                break
        else:
            if texts[-1] == ";" and assigned and texts[0] not in KEYWORDS and is_operand(texts[0]):
                continue
        raise RowError("no part of the line switches as an expression or a statement")
    return f"if ({select}) {new_code} else {old_code}"


def read_table(path, tree, ids):
    rows, seen = [], set()
    for number, raw in enumerate(path.read_text().split("\n"), 1):
        if not raw.strip() or raw.startswith("#"):
            continue
        fields = raw.split("\t")
        if fields[:6] == COLUMNS:
            continue
        where = f"{path.name}:{number}"
        if len(fields) < 5 or len(fields) > 6:
            raise RowError(f"{where}: short or long row ({len(fields)} fields)")
        fields += [""] * (6 - len(fields))
        row = dict(zip(COLUMNS, [field.strip() for field in fields]))
        if not re.fullmatch(r"m\d+", row["id"]) or not row["line"].isdigit():
            raise RowError(f"{where}: unparsable id or line")
        if not row["old"] or not row["new"] or not (tree / row["file"]).is_file():
            raise RowError(f"{where}: {row['id']} has no old or new text, or no file {row['file']}")
        row["number"] = int(row["id"][1:])
        if row["number"] in seen:
            raise RowError(f"{where}: {row['id']} is a second row of number {row['number']}")
        seen.add(row["number"])
        row["selected"] = not ids or row["id"] in ids
        rows.append(row)
    missing = set(ids) - {row["id"] for row in rows}
    if missing:
        raise RowError(f"no rows {' '.join(sorted(missing))}")
    return rows


def strip(line):
    return line.split("//", 1)[0].strip()


# found at its number or, when lines moved, as the only equal line
def locate(lines, row):
    stripped = [strip(line) for line in lines]
    number = int(row["line"])
    if 0 < number <= len(lines) and stripped[number - 1] == row["old"]:
        return number - 1
    if stripped.count(row["old"]) == 1:
        return stripped.index(row["old"])
    raise RowError(f"{row['id']}: line not found in {row['file']}")


# a blank test falls back to the unit testbench that builds the file, else the default test
def test_of(tree, row, default):
    if row["test"]:
        return row["test"]
    unit = pathlib.Path(row["file"]).stem.removeprefix("rpe_")
    if (tree / "dv/unit" / unit).is_dir():
        return f"unit_{unit}"
    name = pathlib.Path(row["file"]).name
    for files in sorted(tree.glob("dv/unit/*/files.f")):
        if any(re.search(rf"(^|/){re.escape(name)}\s*$", line) for line in files.read_text().split("\n")):
            return f"unit_{files.parent.name}"
    return default


def plant(tree, rows):
    errors, by_file = [], {}
    for row in rows:
        by_file.setdefault(row["file"], []).append(row)
    for file, group in by_file.items():
        path = tree / file
        lines = path.read_text().split("\n")
        taken = {}
        for row in group:
            try:
                index = locate(lines, row)
            except RowError as error:
                errors.append(str(error))
                continue
            if index in taken:
                errors.append(f"{row['id']} and {taken[index]['id']} are on line {index + 1} of {file}")
            taken[index] = row
        for index, row in taken.items():
            code = strip(lines[index])
            try:
                switched = switch(row["number"], code, row["new"])
            except RowError as error:
                errors.append(f"{row['id']}: {error}")
                continue
            indent = lines[index][: len(lines[index]) - len(lines[index].lstrip())]
            lines[index] = indent + switched
            row["where"] = index + 1
            row["switched"] = switched
        path.write_text("\n".join(lines))
    if errors:
        raise RowError("\nerror: ".join(errors))


# the package goes first in every file list that names rtl sources itself
def add_package(tree):
    shutil.copy(HERE / "rpe_mutant_pkg.sv", tree / PACKAGE)
    for files in [tree / "rtl/rpe.f"] + sorted(tree.glob("dv/unit/*/files.f")):
        lines = files.read_text().split("\n")
        sources = [line.strip() for line in lines if line.strip().endswith("rpe_pkg.sv")]
        if sources and not any("rpe_mutant_pkg" in line for line in lines):
            entry = sources[0][: -len("rpe_pkg.sv")] + "rpe_mutant_pkg.sv"
            files.write_text(entry + "\n" + "\n".join(lines))


# the builds that do not elaborate, each with its log
def slang(tree):
    failed = {}
    for build, defines in BUILDS.items():
        result = subprocess.run(SLANG + defines, cwd=tree, capture_output=True, text=True)
        if result.returncode != 0:
            failed[build] = result.stdout + result.stderr
    return failed


# each row alone on a scratch copy of rtl/, to name the rows that do not elaborate
def check_each(tree, rows):
    failed = []
    with tempfile.TemporaryDirectory() as scratch:
        scratch = pathlib.Path(scratch)
        shutil.copytree(tree / "rtl", scratch / "rtl")
        for row in rows:
            path = scratch / row["file"]
            saved = path.read_text()
            lines = saved.split("\n")
            index = row["where"] - 1
            lines[index] = lines[index][: len(lines[index]) - len(lines[index].lstrip())] + row["switched"]
            path.write_text("\n".join(lines))
            for build, log in slang(scratch).items():
                errors = [line for line in log.split("\n") if ": error:" in line]
                failed.append(f"{row['id']}: does not elaborate when switched in the {build} build: {errors[:2]}")
            path.write_text(saved)
    return failed


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("table", type=pathlib.Path)
    parser.add_argument("tree", type=pathlib.Path, help="copy of the tree to plant into")
    parser.add_argument("ids", nargs="*", help="rows to list in --jobs, every row is planted")
    parser.add_argument("--jobs", type=pathlib.Path, help="write id, number, test, file and line here")
    parser.add_argument("--default-test", default="random")
    parser.add_argument("--each", action="store_true", help="also check every row alone with slang")
    args = parser.parse_args()
    tree = args.tree.resolve()
    try:
        rows = read_table(args.table, tree, args.ids)
        if not rows:
            raise RowError(f"no rows in {args.table}")
        pristine = {row["file"]: (tree / row["file"]).read_text() for row in rows}
        plant(tree, rows)
    except RowError as error:
        print(f"error: {error}")
        return 1
    for row in rows:
        print(f"{row['id']}\t{row['file']}:{row['where']}\t{row['switched']}")
    add_package(tree)
    failed = []
    broken = slang(tree)
    if broken or args.each:
        # restore the files, so each row is checked on the unchanged design
        switched = {file: (tree / file).read_text() for file in pristine}
        for file, text in pristine.items():
            (tree / file).write_text(text)
        failed = check_each(tree, rows)
        for file, text in switched.items():
            (tree / file).write_text(text)
        if broken and not failed:
            failed = [f"the switched copy does not elaborate in the {build} build, though every row alone does:\n"
                      + log[-3000:] for build, log in broken.items()]
    for line in failed:
        print(f"error: {line}")
    if failed:
        return 1
    if args.jobs:
        args.jobs.write_text("".join(
            f"{row['id']}\t{row['number']}\t{test_of(tree, row, args.default_test)}\t{row['file']}\t{row['where']}\n"
            for row in rows if row["selected"]))
    print(f"{len(rows)} rows switched, slang clean in the {' and '.join(BUILDS)} builds")
    return 0


if __name__ == "__main__":
    sys.exit(main())
