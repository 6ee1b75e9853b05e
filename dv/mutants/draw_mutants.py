#!/usr/bin/env python3
"""Draws the mutant table once: 30 RTL lines, half in control logic, one fault each.
Later draws only add rows (--add, --draw)."""
import argparse
import pathlib
import re
import subprocess
import sys
import tempfile

UNITS = ["ctl", "sched", "rdma", "wdma", "swm", "cur", "mvp", "ime", "fme", "bip"]
SEED = "watzmann-me-mutants"
PER_KIND = 15

# Fixed operator list, tried in this order; the first that applies is used
OPERATORS = [
    (r"==", "!="),
    (r"!=", "=="),
    (r"&&", "||"),
    (r"\|\|", "&&"),
    (r">=", ">"),
    (r"(?<![-=>])>(?![>=])", ">="),
    (r"(?<![<])<(?![<=])", "<="),
    (r"1'b1", "1'b0"),
    (r"1'b0", "1'b1"),
    (r" \+ ", " - "),
    (r" - ", " + "),
    (r"!(?=[a-z_(])", ""),
    (r"~(?=[a-z_(])", ""),
]

CONTROL = re.compile(
    r"valid|ready|state|count|ptr|pointer|busy|idle|abort|done|last|first|full|empty|"
    r"start|grant|pending|seq|release|flush|enable|credit|outstanding")
# Declarations, loop headers and reset branches are not drawn
SKIP = re.compile(
    r"^\s*(//|input|output|logic|localparam|parameter|typedef|import|module|endmodule|"
    r"function|endfunction|assert|assume|cover|for\s*\(|(end\s+else\s+)?if\s*\(!rst_ni\)|"
    r"\w+\s*:\s*$)")


def unit_files():
    for unit in UNITS:
        yield from sorted(pathlib.Path("rtl", unit).glob("*.sv"))


def candidate_lines(paths=None, allowed=None):
    """Lines of PATHS that take a fault. ALLOWED maps a path to the line numbers that
    may be drawn, and a path missing from it has every line."""
    for path in unit_files() if paths is None else paths:
        unit = path.parts[1]
        numbers = (allowed or {}).get(str(path))
        in_checks = False
        for number, text in enumerate(path.read_text().splitlines(), 1):
            if "`ifndef SYNTHESIS" in text:
                in_checks = True
            if in_checks:
                if "`endif" in text:
                    in_checks = False
                continue
            if numbers is not None and number not in numbers:
                continue
            code = text.split("//")[0]
            if SKIP.match(code) or "<=" not in code and "=" not in code and "if" not in code:
                continue
            for pattern, replacement in OPERATORS:
                match = re.search(pattern, code)
                if match:
                    new = code[:match.start()] + replacement + code[match.end():]
                    kind = "control" if CONTROL.search(code) else "data"
                    yield unit, str(path), number, kind, code.strip(), new.strip()
                    break


def draw(rows, count=PER_KIND):
    source = subprocess.run(["bash", "-c", f"yes {SEED} | head -c 65536"],
                            capture_output=True, check=True).stdout
    lines = ["\t".join(map(str, row)) for row in rows]
    with tempfile.NamedTemporaryFile(suffix=".bin") as seed_file:
        seed_file.write(source)
        seed_file.flush()
        result = subprocess.run(["shuf", "-n", str(count), "--random-source", seed_file.name],
                                input="\n".join(lines) + "\n", capture_output=True,
                                text=True, check=True)
    return [line.split("\t") for line in result.stdout.splitlines()]


def add(table, kind):
    """Appends the next line of the same draw for KIND that the table lacks."""
    existing = [line.split("\t") for line in table.read_text().splitlines()[1:]]
    taken = {(row[2], row[5]) for row in existing}
    rows = [r for r in candidate_lines() if r[3] == kind]
    for row in draw(rows, len(rows)):
        if (row[1], row[4]) not in taken:
            index = max(int(r[0][1:]) for r in existing) + 1
            with table.open("a") as out:
                out.write(f"m{index:02d}\t" + "\t".join(row) + f"\tunit_{row[0]}_s1\n")
            print(f"added m{index:02d}")
            return
    sys.exit("no line left to draw")


def changed_lines(base, path):
    """Line numbers of PATH that are new or changed since commit BASE."""
    diff = subprocess.run(["git", "diff", "-U0", base, "--", str(path)],
                          capture_output=True, text=True, check=True).stdout
    numbers = set()
    for start, length in re.findall(r"^@@ -\S+ \+(\d+)(?:,(\d+))? @@", diff, re.M):
        first = int(start)
        numbers.update(range(first, first + int(length or "1")))
    return numbers


def draw_from(table, kind, count, files, base):
    """Appends COUNT rows of KIND drawn from FILES. A file that existed at BASE offers
    only its lines changed since then."""
    existing = [line.split("\t") for line in table.read_text().splitlines()[1:]]
    taken = {(row[2], row[5]) for row in existing}
    paths = [pathlib.Path(name) for name in files]
    allowed = {}
    for path in paths:
        known = subprocess.run(["git", "cat-file", "-e", f"{base}:{path}"],
                               capture_output=True).returncode == 0
        if known:
            allowed[str(path)] = changed_lines(base, path)
    rows = [r for r in candidate_lines(paths, allowed) if r[3] == kind]
    chosen = [row for row in draw(rows, len(rows)) if (row[1], row[4]) not in taken][:count]
    if len(chosen) < count:
        sys.exit(f"only {len(chosen)} {kind} lines left to draw")
    index = max(int(r[0][1:]) for r in existing)
    with table.open("a") as out:
        for row in chosen:
            index += 1
            out.write(f"m{index:02d}\t" + "\t".join(row) + f"\tunit_{row[0]}_s1\n")
            print(f"added m{index:02d} {row[1]}:{row[2]}")


def main():
    table = pathlib.Path("dv/mutants/mutants.tsv")
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--add", choices=["control", "data"],
                        help="append the next line of the first draw for this kind")
    parser.add_argument("--draw", nargs=2, metavar=("KIND", "COUNT"),
                        help="append COUNT rows of KIND (control or data) from FILES")
    parser.add_argument("--base", default="f727642",
                        help="commit before which FILES are compared (--draw)")
    parser.add_argument("files", nargs="*")
    args = parser.parse_args()
    if args.add:
        add(table, args.add)
        return
    if args.draw:
        kind, count = args.draw
        if kind not in ("control", "data") or not args.files:
            parser.error("--draw takes control or data, a count and at least one file")
        draw_from(table, kind, int(count), args.files, args.base)
        return
    if table.exists():
        sys.exit("the table exists; later draws only add rows (--add, --draw)")
    rows = list(candidate_lines())
    chosen = draw([r for r in rows if r[3] == "control"]) + draw([r for r in rows if r[3] == "data"])
    with table.open("w") as out:
        out.write("id\tunit\tfile\tline\tkind\told\tnew\ttest\n")
        for index, row in enumerate(chosen, 1):
            out.write(f"m{index:02d}\t" + "\t".join(row) + f"\tunit_{row[0]}_s1\n")
    print(f"{len(chosen)} mutants written to {table}")


if __name__ == "__main__":
    main()
