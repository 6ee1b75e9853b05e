#!/usr/bin/env python3
"""Draws the mutant table once: 30 RTL lines, half in control logic, one fault each."""
import pathlib
import re
import subprocess
import sys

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


def candidate_lines():
    for unit in UNITS:
        for path in sorted(pathlib.Path("rtl", unit).glob("*.sv")):
            in_checks = False
            for number, text in enumerate(path.read_text().splitlines(), 1):
                if "`ifndef SYNTHESIS" in text:
                    in_checks = True
                if in_checks:
                    if "`endif" in text:
                        in_checks = False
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
    pathlib.Path("build").mkdir(exist_ok=True)
    seed_file = pathlib.Path("build/mutant_seed.bin")
    seed_file.write_bytes(source)
    lines = ["\t".join(map(str, row)) for row in rows]
    result = subprocess.run(["shuf", "-n", str(count), "--random-source", str(seed_file)],
                            input="\n".join(lines) + "\n", capture_output=True, text=True,
                            check=True)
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


def main():
    table = pathlib.Path("dv/mutants/mutants.tsv")
    if len(sys.argv) == 3 and sys.argv[1] == "--add":
        add(table, sys.argv[2])
        return
    if table.exists():
        sys.exit("the table exists; later draws only add rows (--add control|data)")
    rows = list(candidate_lines())
    chosen = draw([r for r in rows if r[3] == "control"]) + draw([r for r in rows if r[3] == "data"])
    with table.open("w") as out:
        out.write("id\tunit\tfile\tline\tkind\told\tnew\ttest\n")
        for index, row in enumerate(chosen, 1):
            out.write(f"m{index:02d}\t" + "\t".join(row) + f"\tunit_{row[0]}_s1\n")
    print(f"{len(chosen)} mutants written to {table}")


if __name__ == "__main__":
    main()
