#!/usr/bin/env python3
"""Draw mutant lines with shuf and append them to dv/mutants/mutants.tsv.

Rows already in the table are kept; a new draw only adds rows for units that
have none yet. Each drawn line gets the first operator of a fixed list that
applies to it.
"""
import os
import re
import subprocess
import sys

TABLE = "dv/mutants/mutants.tsv"
HEADER = "id\tunit\tfile\tline\tclass\told\tnew\ttest"

# Fixed operator list, tried in this order
OPERATORS = [
    ("control", re.compile(r"==(?!=)"), "!="),
    ("control", re.compile(r"!=(?!=)"), "=="),
    ("control", re.compile(r"&&"), "||"),
    ("control", re.compile(r"\|\|"), "&&"),
    ("control", re.compile(r"(?<![<>=!])<(?![<=])"), "<="),
    ("control", re.compile(r"(?<![<>=!])>=(?!=)"), ">"),
    ("control", re.compile(r"\bif \(!"), "if ("),
    ("control", re.compile(r"\bif \((?!!)"), "if (!"),
    ("data", re.compile(r"(?<=[\w\]\)]) \^ (?=[\w\(\{])"), " | "),
    ("data", re.compile(r" \+ 1'b1"), " + 1'b0"),
    ("data", re.compile(r" \+ (?=\d)"), " - "),
    ("data", re.compile(r" - (?=\d)"), " + "),
    ("data", re.compile(r"~(?=[\w\(])"), ""),
    ("data", re.compile(r"\[(\d+)\]"), None),
]


def candidates(path):
    out = []
    with open(path) as fh:
        for num, text in enumerate(fh, 1):
            body = text.split("//")[0]
            if not body.strip() or re.match(r"\s*(module|input|output|localparam|parameter|`|wire\s|reg\s)", body):
                continue
            # Loop headers, resets and replication counts give build errors or equivalents
            if re.search(r"\bfor \(|rst_n|\{\(", body):
                continue
            for cls, pat, new in OPERATORS:
                m = pat.search(body)
                if not m:
                    continue
                if new is None:
                    idx = int(m.group(1))
                    repl = "[%d]" % (idx + 1 if idx == 0 else idx - 1)
                else:
                    repl = new
                mutated = body[: m.start()] + repl + body[m.end():]
                out.append((num, cls, text.rstrip("\n"), mutated.rstrip() + text[len(body):].rstrip("\n")))
                break
    return out


def main():
    unit, count, test = sys.argv[1], int(sys.argv[2]), sys.argv[3]
    files = sorted(
        os.path.join("rtl", unit, f) for f in os.listdir(os.path.join("rtl", unit)) if f.endswith(".v")
    )
    rows = []
    if os.path.exists(TABLE):
        with open(TABLE) as fh:
            rows = [line.rstrip("\n").split("\t") for line in fh if line.strip() and not line.startswith("id\t")]
    if any(r[1] == unit for r in rows):
        sys.exit("mutants: unit %s already drawn" % unit)

    pool = {"control": [], "data": []}
    for path in files:
        for num, cls, old, new in candidates(path):
            pool[cls].append("%s\t%d\t%s\t%s\t%s" % (path, num, cls, old.strip(), new.strip()))

    picked = []
    for cls, want in (("control", (count + 1) // 2), ("data", count // 2)):
        if not pool[cls]:
            continue
        seed = "cgf-%s-%s" % (unit, cls)
        tmp = "build/mutants_pool.txt"
        os.makedirs("build", exist_ok=True)
        with open(tmp, "w") as fh:
            fh.write("\n".join(pool[cls]) + "\n")
        with open("build/mutants_seed.bin", "wb") as fh:
            fh.write((seed * 65536).encode())
        proc = subprocess.run(
            ["shuf", "-n", str(want), "--random-source=build/mutants_seed.bin", tmp],
            capture_output=True,
            check=True,
            text=True,
        )
        picked += [line for line in proc.stdout.splitlines() if line]

    start = len(rows) + 1
    with open(TABLE, "a") as fh:
        if not rows and (not os.path.exists(TABLE) or os.path.getsize(TABLE) == 0):
            fh.write(HEADER + "\n")
        for n, line in enumerate(picked):
            path, num, cls, old, new = line.split("\t")
            fh.write("M%02d\t%s\t%s\t%s\t%s\t%s\t%s\t%s\n" % (start + n, unit, path, num, cls, old, new, test))


if __name__ == "__main__":
    main()
