#!/usr/bin/env python3
"""One-line RTL mutants: draw rows into dv/mutants/mutants.tsv, or run them.

draw UNIT COUNT TEST   add COUNT rows for UNIT, half on control lines
fill FILE COUNT        add rows to FILE until it has COUNT, on lines that decide control flow,
                       counts, compares, resets or clock enables; their test is 'pending' until
                       a test that kills them is named
run [UNIT|ID ...]      apply each row to a copy of rtl/ and run its test, or prove it
                       equivalent with eqy where the test is eqy:<module>
"""
import csv
import os
import re
import shutil
import subprocess
import sys
from concurrent.futures import ThreadPoolExecutor
from pathlib import Path

ROOT = Path(__file__).resolve().parent.parent
TABLE = ROOT / "dv" / "mutants" / "mutants.tsv"
FIELDS = ["id", "unit", "file", "line", "kind", "old", "new", "test"]

# fixed operator list, tried in this order
OPERATORS = [
    (r"==", "!="),
    (r"!=", "=="),
    (r"&&", "||"),
    (r"\|\|", "&&"),
    (r"(?<![<>=!])>=", ">"),
    (r"(?<![<>=!])<(?![<=])", "<="),
    (r"\+ 1'b1", "+ 2'd2"),
    (r"- 1'b1", "+ 1'b1"),
    (r"\+ 1\b", "+ 2"),
    (r"- 1\b", "+ 1"),
    (r"1'b1", "1'b0"),
    (r"1'b0", "1'b1"),
    (r"\^", "|"),
    (r"(?<![&])&(?![&])", "|"),
    (r"!(?!=)", ""),
    (r"~", ""),
    (r"(\d+)'d(\d+)", lambda m: f"{m.group(1)}'d{int(m.group(2)) ^ 1}"),
]
DECIDES = re.compile(r"\b(if|case|else)\b|==|!=|>=|(?<![<>=!-])<(?![<=])|(?<![-=])>(?![>=])|\?|"
                     r"(count|counter|rst|reset|clk|enable|gate|state|phase|valid|ready|done|last|"
                     r"req|ack|busy|start|stop|abort|select|load|shift|timer|expired)")
CONTROL = re.compile(r"\b(if|case|state|phase|count|counter|valid|ready|done|req|ack|busy|"
                     r"start|stop|abort|enable|en|load|last|timeout|retry|retries)\b")
SKIP = re.compile(r"^\s*(//|import|localparam|parameter|input|output|logic|typedef|module|"
                  r"endmodule|assert|cover|property|`)")


def load():
    if not TABLE.exists():
        return []
    with TABLE.open() as f:
        return list(csv.DictReader(f, delimiter="\t"))


def save(rows):
    TABLE.parent.mkdir(parents=True, exist_ok=True)
    with TABLE.open("w", newline="") as f:
        writer = csv.DictWriter(f, FIELDS, delimiter="\t", lineterminator="\n")
        writer.writeheader()
        writer.writerows(rows)


def mutate(text):
    for pattern, replacement in OPERATORS:
        match = re.search(pattern, text)
        if match:
            new = replacement(match) if callable(replacement) else replacement
            return text[:match.start()] + new + text[match.end():]
    return None


def candidates(unit):
    found = []
    for path in sorted((ROOT / "rtl").glob(f"{unit}*.sv")):
        if path.name.endswith("_if.sv"):
            continue
        for number, text in enumerate(path.read_text().splitlines(), 1):
            if SKIP.match(text) or not text.strip() or mutate(text) is None:
                continue
            kind = "control" if CONTROL.search(text) else "data"
            found.append(f"{path.relative_to(ROOT)}\t{number}\t{kind}")
    return found


def shuf(lines, seed):
    source = ROOT / "build" / "mutants" / f"random-{seed}"
    source.parent.mkdir(parents=True, exist_ok=True)
    source.write_text(f"{seed}\n" * 20000)
    out = subprocess.run(["shuf", f"--random-source={source}"], input="\n".join(lines) + "\n",
                         capture_output=True, text=True, check=True).stdout
    return [line for line in out.splitlines() if line]


def fill(file, count):
    rows = load()
    path = ROOT / file
    taken = {r["line"] for r in rows if r["file"] == file}
    need = count - len(taken)
    if need <= 0:
        return
    pool = []
    for number, text in enumerate(path.read_text().splitlines(), 1):
        if SKIP.match(text) or not text.strip() or mutate(text) is None or str(number) in taken:
            continue
        pool.append(f"{number}\t{'decides' if DECIDES.search(text) else 'other'}")
    pool = shuf(pool, Path(file).stem)
    picked = [c for c in pool if c.endswith("decides")][:need]
    picked += [c for c in pool if c not in picked][:need - len(picked)]
    next_id = max([int(r["id"]) for r in rows] + [0]) + 1
    lines = path.read_text().splitlines()
    for entry in picked:
        line = entry.split("\t")[0]
        old = lines[int(line) - 1]
        kind = "control" if CONTROL.search(old) or DECIDES.search(old) else "data"
        rows.append({"id": str(next_id), "unit": Path(file).stem, "file": file, "line": line, "kind": kind,
                     "old": old.strip(), "new": mutate(old).strip(), "test": "pending"})
        next_id += 1
    save(rows)


def draw(unit, count, test):
    rows = load()
    taken = {(r["file"], r["line"]) for r in rows}
    pool = [c for c in shuf(candidates(unit), unit) if tuple(c.split("\t")[:2]) not in taken]
    want = {"control": (count + 1) // 2, "data": count // 2}
    picked = []
    for kind in ("control", "data"):
        picked += [c for c in pool if c.endswith(kind)][:want[kind]]
    if len(picked) < count:
        rest = [c for c in pool if c not in picked]
        picked += rest[:count - len(picked)]
    next_id = max([int(r["id"]) for r in rows] + [0]) + 1
    for entry in picked:
        file, line, kind = entry.split("\t")
        old = (ROOT / file).read_text().splitlines()[int(line) - 1]
        rows.append({"id": str(next_id), "unit": unit, "file": file, "line": line, "kind": kind,
                     "old": old.strip(), "new": mutate(old).strip(), "test": test})
        next_id += 1
    save(rows)


EQY_SCRIPT = """[gold]
read_slang {gold} --top {top}
prep -top {top}

[gate]
read_slang {gate} --top {top}
prep -top {top}

[strategy sby]
use sby
depth 4
engine smtbmc bitwuzla
"""


def prove_equivalent(row, work):
    # eqy:<module> rows: the mutated module against the original, packages read with both
    top = row["test"].split(":", 1)[1]
    packages = [str(ROOT / "rtl" / name) for name in ("wtn_pkg.sv", "wtn_tables_pkg.sv")]
    script = work / "equivalence.eqy"
    script.write_text(EQY_SCRIPT.format(top=top, gold=" ".join(packages + [str(ROOT / row["file"])]),
                                        gate=" ".join(packages + [str(work / row["file"])])))
    result = subprocess.run(["eqy", "-f", script.name], cwd=work, capture_output=True, text=True)
    (work / "eqy.log").write_text(result.stdout + result.stderr)
    return "equivalent" if result.returncode == 0 else "not proved"


def run_one(row):
    if row["test"].startswith("waived"):
        return "waived"
    if row["test"] == "pending":
        return "no test named"
    work = ROOT / "build" / "mutants" / f"m{row['id']}"
    shutil.rmtree(work, ignore_errors=True)
    shutil.copytree(ROOT / "rtl", work / "rtl")
    target = work / row["file"]
    lines = target.read_text().splitlines()
    hits = [i for i, text in enumerate(lines) if text.strip() == row["old"]]
    if not hits:
        return "line gone"
    index = min(hits, key=lambda i: abs(i + 1 - int(row["line"])))
    indent = lines[index][:len(lines[index]) - len(lines[index].lstrip())]
    lines[index] = indent + row["new"]
    target.write_text("\n".join(lines) + "\n")
    if row["test"].startswith("eqy:"):
        return prove_equivalent(row, work)
    env = dict(os.environ, RTL_DIR=str(work / "rtl"), BUILD=str(work / "build"))
    test = row["test"]
    build = subprocess.run(["make", "-s", f"build-{test.split(':')[0]}"], cwd=ROOT, env=env,
                           capture_output=True, text=True)
    if build.returncode != 0:
        return "does not build"
    result = subprocess.run(["make", "-s", f"run-{test.replace(':', '-')}"], cwd=ROOT, env=env,
                            capture_output=True, text=True)
    (work / "run.log").write_text(result.stdout + result.stderr)
    return "killed" if result.returncode != 0 else "SURVIVED"


def run(selection):
    rows = [r for r in load() if not selection or r["unit"] in selection or r["id"] in selection]
    workers = max(1, (os.cpu_count() or 2) // 2)
    with ThreadPoolExecutor(workers) as pool:
        verdicts = list(pool.map(run_one, rows))
    killed = waived = equivalent = 0
    for row, verdict in zip(rows, verdicts):
        killed += verdict == "killed"
        waived += verdict == "waived"
        equivalent += verdict == "equivalent"
        print(f"mutant {row['id']} {row['unit']} {row['file']}:{row['line']} {verdict}")
    print(f"{waived} waived, listed with their reasons in {TABLE.relative_to(ROOT)}")
    print(f"{equivalent} proved equivalent by eqy")
    print(f"{killed + equivalent} passed, {len(rows) - killed - waived - equivalent} failed")
    return killed + waived + equivalent == len(rows)


if __name__ == "__main__":
    if len(sys.argv) >= 5 and sys.argv[1] == "draw":
        draw(sys.argv[2], int(sys.argv[3]), sys.argv[4])
    elif len(sys.argv) >= 4 and sys.argv[1] == "fill":
        fill(sys.argv[2], int(sys.argv[3]))
    elif len(sys.argv) >= 2 and sys.argv[1] == "run":
        sys.exit(0 if run(sys.argv[2:]) else 1)
    else:
        sys.exit(__doc__)
