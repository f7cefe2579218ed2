#!/usr/bin/env python3
import pathlib
import re
import subprocess
import sys

ROOT = pathlib.Path(__file__).resolve().parents[2]
TABLE = ROOT / "dv" / "mutants" / "mutants.tsv"
REMOVED = ROOT / "dv" / "mutants" / "removed.tsv"
SEED = ROOT / "dv" / "tests" / "cases" / "mutant_draw.seed"
COUNT = 30

# unit folder to the bench that must catch its faults
BENCHES = {
    "prim": "prim",
    "router": "router",
    "admit": "admit",
    "egress": "egress",
    "ingress": "ingress",
    "csr": "csr",
    "top": "top",
}

# fixed operator list, tried in turn from a row-dependent start
OPERATORS = [
    ("==", "!="),
    ("!=", "=="),
    ("&&", "||"),
    ("||", "&&"),
    (" + 1", " - 1"),
    (" - 1", " + 1"),
    ("1'b1", "1'b0"),
    ("1'b0", "1'b1"),
    (" > ", " >= "),
    (" < ", " <= "),
    ("if (", "if (!"),
    ("'0", "'1"),
]

CONTROL = re.compile(r"\b(if|case|else)\b|valid|ready|credit|state|grant|request|full|empty|"
                     r"count|pointer|busy|free|enable|accept|stall|discard")
SKIP = re.compile(r"^\s*(//|input|output|inout|logic|localparam|parameter|import|typedef|"
                  r"module|endmodule|interface|modport|assert|assume|cover|property|end|begin|"
                  r"`)|\$(display|error|fatal|info|warning)")

HEADER = ("# deliberate test bugs: one-line faults applied to a copy of the design, never "
          "to the product\n"
          "id\tfile\tline\tkind\told\tnew\ttest\n")


def applicable(text):
    return [pair for pair in OPERATORS if pair[0] in text]


def candidates():
    pool = {"control": [], "data": []}
    for path in sorted((ROOT / "rtl").rglob("*.sv")):
        relative = path.relative_to(ROOT)
        unit = relative.parts[1]
        if unit not in BENCHES or path.name.endswith("_checker.sv"):
            continue
        for number, text in enumerate(path.read_text().splitlines(), start=1):
            if SKIP.search(text) or not applicable(text):
                continue
            kind = "control" if CONTROL.search(text) else "data"
            pool[kind].append(f"{relative}:{number}")
    return pool


def shuffle(lines, count):
    result = subprocess.run(["shuf", "-n", str(count), f"--random-source={SEED}"],
                            input="\n".join(lines) + "\n", capture_output=True, text=True,
                            check=True)
    return [line for line in result.stdout.splitlines() if line]


def main():
    rows = []
    if TABLE.exists():
        rows = [line.split("\t") for line in TABLE.read_text().splitlines()[2:] if line]
    # removed rows keep their ids and places, so a new draw never reuses either
    removed = []
    if REMOVED.exists():
        removed = [line.split("\t") for line in REMOVED.read_text().splitlines()
                   if line and not line.startswith("#") and not line.startswith("id\t")]
    taken = {f"{row[1]}:{row[2]}" for row in rows + removed}
    last_id = max((int(row[0][1:]) for row in rows + removed), default=0)
    pool = candidates()
    wanted = COUNT - len(rows)
    if wanted <= 0:
        print(f"{len(rows)} rows already drawn")
        return 0

    control_count = max(0, COUNT // 2 - sum(row[3] == "control" for row in rows))
    drawn = [("control", place) for place in shuffle(
        [place for place in pool["control"] if place not in taken], control_count)]
    drawn += [("data", place) for place in shuffle(
        [place for place in pool["data"] if place not in taken], wanted - len(drawn))]

    for kind, place in drawn:
        file_name, number = place.rsplit(":", 1)
        text = (ROOT / file_name).read_text().splitlines()[int(number) - 1]
        options = applicable(text)
        old, new = options[len(rows) % len(options)]
        position = text.index(old)
        mutated = text[:position] + new + text[position + len(old):]
        bench = BENCHES[pathlib.Path(file_name).parts[1]]
        last_id += 1
        rows.append([f"M{last_id:02d}", file_name, number, kind, text.strip(),
                     mutated.strip(), bench])

    TABLE.write_text(HEADER + "".join("\t".join(row) + "\n" for row in rows))
    print(f"{len(rows)} rows in {TABLE.relative_to(ROOT)}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
