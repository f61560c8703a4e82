#!/usr/bin/env python3
"""One-line RTL mutants: draw rows into dv/mutants/mutants.tsv, or run them.

draw UNIT COUNT TEST   add COUNT rows for UNIT, half on control lines
fill FILE COUNT        add rows to FILE until it has COUNT, on lines that decide control flow,
                       counts, compares, resets or clock enables; their test is 'pending' until
                       a test that kills them is named
new REV                add a 'pending' row for every line of rtl/ (interfaces and checkers left
                       out) added since git revision REV that an operator applies to
run [UNIT|ID ...]      apply each row to a copy of rtl/ and run its test: unit-<name> (the whole
                       unit suite), unit-<name>:<test>[,<test>], top:<test>, eqy:<module> and
                       equiv:<module>, which prove the mutated module equivalent with eqy or with
                       the equiv passes of Yosys, equiv-top:<module>, the same passes on the module's
                       own logic with its submodules as black boxes, or pdr:<module> and
                       pdr-macros:<module>, which
                       prove it equivalent to the original from reset with SymbiYosys, or
                       formal:<proof>[:<task>], which runs that proof of dv/formal on the copy
                       (its default tasks where none is named) and kills the row only with a
                       counterexample; a passing proof leaves it not killed, and an error, a
                       time-out or an undecided engine is reported as such

MUTANT_WORKERS (4) rows run side by side, MUTANT_JOBS (2) make jobs of a build, MUTANT_OPT_FAST
(-O0) the c++ optimization of the mutant builds, MUTANT_CPU_LIMIT (3600) seconds of cpu for each
process of a build, test or proof, MUTANT_PROOF_LIMIT (300) for each engine of a pdr proof,
MUTANT_FORMAL_LIMIT (1200) for each process of a formal: proof, and MUTANT_WALL_LIMIT (21600)
seconds for any one command.
"""
import csv
import os
import re
import shutil
import signal
import subprocess
import sys
import threading
import time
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


def new_lines(rev):
    rows = load()
    taken = {(r["file"], r["line"]) for r in rows}
    diff = subprocess.run(["git", "diff", "-U0", rev, "--", "rtl/*.sv"], cwd=ROOT, capture_output=True,
                          text=True, check=True).stdout
    next_id = max([int(r["id"]) for r in rows] + [0]) + 1
    file = None
    for text in diff.splitlines():
        if text.startswith("+++ "):
            file = text[6:] if text.startswith("+++ b/") else None
            if file and (file.endswith("_if.sv") or "/chk/" in file):
                file = None
            continue
        match = re.match(r"@@ -\S+ \+(\d+)", text)
        if match:
            number = int(match.group(1))
            continue
        if file is None or not text.startswith("+"):
            continue
        old = text[1:]
        line = str(number)
        number += 1
        if SKIP.match(old) or not old.strip() or mutate(old) is None or (file, line) in taken:
            continue
        kind = "control" if CONTROL.search(old) or DECIDES.search(old) else "data"
        rows.append({"id": str(next_id), "unit": Path(file).stem, "file": file, "line": line, "kind": kind,
                     "old": old.strip(), "new": mutate(old).strip(), "test": "pending"})
        next_id += 1
    save(rows)


EQY_SCRIPT = """[gold]
read_slang -F {gold} --top {top} --allow-toplevel-iface-ports
prep -top {top}

[gate]
read_slang -F {gate} --top {top} --allow-toplevel-iface-ports
prep -top {top}

[strategy sby]
use sby
depth 4
engine smtbmc bitwuzla
"""


def prove_equivalent(row, work):
    # eqy:<module> rows: the mutated module against the original, each read with its whole file
    # list, so that a mutant in a package or a submodule is seen, and with interface ports as ports
    top = row["test"].split(":", 1)[1]
    script = work / "equivalence.eqy"
    script.write_text(EQY_SCRIPT.format(top=top, gold=work / "gold" / "wtn.f", gate=work / "rtl" / "wtn.f"))
    status = command(["eqy", "-f", "-j", BUILD_JOBS, script.name], dict(os.environ), work / "eqy.log", cwd=work)
    return "equivalent" if status == 0 else "not proved"


# mutant builds: no coverage counting, c++ through ccache at a lighter optimization
WORKERS = int(os.environ.get("MUTANT_WORKERS", "4"))
BUILD_JOBS = os.environ.get("MUTANT_JOBS", "2")
OPT_FAST = os.environ.get("MUTANT_OPT_FAST", "-O0")
CPU_LIMIT = int(os.environ.get("MUTANT_CPU_LIMIT", "3600"))
WALL_LIMIT = int(os.environ.get("MUTANT_WALL_LIMIT", "21600"))
BUILD_ROOT = ROOT / os.environ.get("BUILD", "build") / "mutants"
FAILED = re.compile(r"^(RESULT FAIL |FAIL |%Error|%Fatal)", re.M)


# cpu seconds of the row that this thread runs, summed over its commands
LEDGER = threading.local()


def command(args, env, log, cwd=ROOT, cpu_limit=None, whole=True):
    # Every process of the command may use cpu_limit seconds of cpu, and the whole command
    # WALL_LIMIT seconds, far above any measured figure, so a hung mutant ends. A command whose
    # processes used the limit between them may have had one stopped by it, so it returns None,
    # which is never a result. whole=False leaves that sum to the caller, for a proof whose
    # engines run side by side and pass only on a finished proof.
    limit = cpu_limit or CPU_LIMIT
    fired = threading.Event()

    def backstop():
        fired.set()
        try:
            os.killpg(process.pid, signal.SIGKILL)
        except ProcessLookupError:
            pass

    with open(log, "w") as out:
        process = subprocess.Popen(["prlimit", f"--cpu={limit}", "--"] + list(args), cwd=cwd, env=env,
                                   stdout=out, stderr=subprocess.STDOUT, start_new_session=True)
        timer = threading.Timer(WALL_LIMIT, backstop)
        timer.start()
        _, code, usage = os.wait4(process.pid, 0)
        timer.cancel()
    process.returncode = os.waitstatus_to_exitcode(code)
    cpu = usage.ru_utime + usage.ru_stime
    LEDGER.cpu = getattr(LEDGER, "cpu", 0.0) + cpu
    if fired.is_set() or (whole and cpu >= limit):
        with open(log, "a") as out:
            out.write(f"stopped by the runner's limit of {limit} s of cpu or {WALL_LIMIT} s of wall time\n")
        return None
    return process.returncode


# pdr:<module> rows: the original and the mutated module side by side in one miter, started in
# reset and proved by SymbiYosys with abc pdr. pdr-macros:<module> reads the design as synthesis
# does, with WTN_IHP_MACROS defined and the kit's functional model of RM_IHPSG13_1P_256x64.
# Every flop without a reset starts at zero in both copies, and an x of the RTL is read as zero,
# so that no optimization can take it for a don't-care. The cells that make an x of their own
# (a select past the end, a division by zero) are mapped to gates first, so that theirs is too.
MITER_SCRIPT = """{kit}read_slang {defines}-F {gold} --top {top} --allow-toplevel-iface-ports
prep -flatten -top {top}
rename {top} gold
design -stash gold
{kit}read_slang {defines}-F {gate} --top {top} --allow-toplevel-iface-ports
prep -flatten -top {top}
rename {top} gate
design -stash gate
design -copy-from gold -as gold gold
design -copy-from gate -as gate gate
miter -equiv -flatten gold gate miter
hierarchy -top miter
memory_map
setundef -zero -init
techmap t:$shiftx t:$div t:$mod t:$divfloor t:$modfloor
setundef -zero
write_rtlil miter.il
"""

PROOF_SBY = """[options]
mode prove
{multiclock}

[engines]
abc scorr; pdr
abc &get -n; &scorr; &put; pdr

[script]
read_rtlil miter.il
read_verilog -sv -formal proof.sv
prep -top wtn_proof

[files]
miter.il
proof.sv
"""

# equiv:<module> rows: both modules flattened in plain Yosys, their nets paired by name, identical
# cells merged by equiv_struct and the rest proved by equiv_simple and equiv_induct, which is
# equivalence from every pair of equal states
EQUIV_SCRIPT = """read_slang -F {gold} --top {top} --allow-toplevel-iface-ports
prep -flatten -top {top}
setundef -zero
rename {top} gold
design -stash gold
read_slang -F {gate} --top {top} --allow-toplevel-iface-ports
prep -flatten -top {top}
setundef -zero
rename {top} gate
design -stash gate
design -copy-from gold -as gold gold
design -copy-from gate -as gate gate
memory_map
async2sync
equiv_make gold gate equiv
hierarchy -top equiv
equiv_struct -icells
equiv_simple
equiv_induct
equiv_status -assert
"""

# equiv-top:<module> rows: a mutant in a module's own logic, with every submodule the same in both
# copies, so the submodules stay black boxes. wtn_top flattened is too large for equiv_simple
EQUIV_TOP_SCRIPT = """read_slang -F {gold} --top {top} --keep-hierarchy --allow-toplevel-iface-ports
hierarchy -top {top}
blackbox =* ={top} %d
select -clear
proc
opt_clean
setundef -zero
rename {top} gold
design -stash gold
read_slang -F {gate} --top {top} --keep-hierarchy --allow-toplevel-iface-ports
hierarchy -top {top}
blackbox =* ={top} %d
select -clear
proc
opt_clean
setundef -zero
rename {top} gate
design -stash gate
design -copy-from gold -as gold gold
design -copy-from gate -as gate gate
async2sync
equiv_make gold gate equiv
hierarchy -top equiv
equiv_struct -icells
equiv_simple
equiv_induct
equiv_status -assert
"""


def prove_structural(row, work):
    kind, top = row["test"].split(":", 1)
    script = EQUIV_TOP_SCRIPT if kind == "equiv-top" else EQUIV_SCRIPT
    (work / "equiv.ys").write_text(script.format(top=top, gold=work / "gold" / "wtn.f",
                                                 gate=work / "rtl" / "wtn.f"))
    status = command(["yosys", "-q", "-l", "equiv.log", "-s", "equiv.ys"], dict(os.environ),
                     work / "yosys.log", cwd=work)
    log = (work / "equiv.log").read_text(errors="replace") if (work / "equiv.log").exists() else ""
    return "equivalent" if status == 0 and "Equivalence successfully proven!" in log else "not proved"


CLOCK = re.compile(r"^(clk|clk_\w+|\w+_clk|tck)$")
RESET = re.compile(r"(^|_)(rst|reset)(_|$)")
PROOF_LIMIT = int(os.environ.get("MUTANT_PROOF_LIMIT", "300"))
WAIVER_LIMIT = 2


def kit_model():
    kit = Path(os.environ.get("PDK_ROOT", "/nonexistent")) / "ihp-sg13g2" / "libs.ref" / "sg13g2_sram" / "verilog"
    files = [kit / "RM_IHPSG13_1P_256x64_c2_bm_bist.v", kit / "RM_IHPSG13_1P_core_behavioral_bm_bist.v"]
    return files if all(f.exists() for f in files) else None


def proof_wrapper(ports):
    # ports: (direction, width, name) of the miter, inputs in_<name> and the output trigger. Names
    # of interface ports hold a dot, so every name is written escaped.
    inputs = [(width, name) for direction, width, name in ports if direction == "input"]
    clocks = [name for _, name in inputs if CLOCK.match(name[3:])]
    resets = [name for _, name in inputs if RESET.search(name[3:])]
    held = " && ".join(f"!\\{name} " if name.endswith("_n") else f"\\{name} " for name in resets) or "1'b1"
    lines = ["module wtn_proof ("]
    lines.append(",\n".join(f"    input wire [{width - 1}:0] \\{name} " for width, name in inputs))
    lines.append(");")
    lines.append("  wire trigger;")
    lines.append("  miter u_miter (")
    lines.append(",\n".join(f"      .\\{name} (\\{name} )" for _, name in inputs) + ",\n      .trigger(trigger)")
    lines.append("  );")
    if len(clocks) > 1:
        # every reset is held until each clock has risen once from low, so that every flop has
        # taken its reset before the outputs are compared
        width = len(clocks)
        joined = "{" + ", ".join(f"\\{name} " for name in clocks) + "}"
        lines.append(f"  reg [{width - 1}:0] clock_last = '1;")
        lines.append(f"  reg [{width - 1}:0] clock_seen = '0;")
        lines.append("  always @($global_clock) begin")
        lines.append(f"    clock_last <= {joined};")
        lines.append(f"    clock_seen <= clock_seen | ({joined} & ~clock_last);")
        lines.append("  end")
        lines.append("  wire started = &clock_seen;")
    else:
        lines.append("  reg started = 1'b0;")
        event = f"posedge \\{clocks[0]} " if clocks else "$global_clock"
        lines.append(f"  always @({event}) started <= 1'b1;")
    lines.append("  always @* begin")
    lines.append(f"    if (!started) assume ({held});")
    lines.append("    if (started) assert (!trigger);")
    lines.append("  end")
    lines.append("endmodule")
    return "\n".join(lines) + "\n", len(clocks) > 1


FALLING = re.compile(r"^\s*(parameter \\CLK_POLARITY (1'b?)?0$|cell \$_[A-Z]*DFF[A-Z]*_N)", re.M)


def falling_flops(miter):
    return FALLING.search(miter.read_text()) is not None


def prove_from_reset(row, work):
    kind, top = row["test"].split(":", 1)
    kit_read, defines = "", ""
    if kind == "pdr-macros":
        kit = kit_model()
        if kit is None:
            (work / "proof.log").write_text("no kit model of RM_IHPSG13_1P_256x64 under PDK_ROOT\n")
            return "not proved"
        kit_read = f"read_verilog -DFUNCTIONAL {' '.join(map(str, kit))}\n"
        defines = "-D WTN_IHP_MACROS "
    (work / "miter.ys").write_text(MITER_SCRIPT.format(
        top=top, gold=work / "gold" / "wtn.f", gate=work / "rtl" / "wtn.f", kit=kit_read,
        defines=defines))
    if command(["yosys", "-q", "-l", "miter.log", "-s", "miter.ys"], dict(os.environ), work / "yosys.log",
               cwd=work) != 0:
        return "not proved"
    ports = []
    for text in (work / "miter.il").read_text().splitlines():
        match = re.match(r"\s*wire (?:width (\d+) )?(input|output) \d+ \\(\S+)$", text)
        if match:
            ports.append((match.group(2), int(match.group(1) or 1), match.group(3)))
    wrapper, multiclock = proof_wrapper(ports)
    # a falling-edge flop needs multiclock, because without it the aiger the engines read has
    # every flop on the rising edge of one global clock
    multiclock = multiclock or falling_flops(work / "miter.il")
    (work / "proof.sv").write_text(wrapper)
    (work / "proof.sby").write_text(PROOF_SBY.format(multiclock="multiclock on" if multiclock else ""))
    status = command(["sby", "-f", "proof.sby"], dict(os.environ), work / "proof.log", cwd=work,
                     cpu_limit=PROOF_LIMIT, whole=False)
    log = (work / "proof.log").read_text(errors="replace")
    # a time-out, an error or an undecided engine is never a proof
    return "equivalent" if status == 0 and re.search(r"DONE \(PASS, rc=0\)", log) else "not proved"


# formal:<proof>[:<task>] rows: one SymbiYosys proof of dv/formal run on the mutated copy. The
# proof file is copied with every entry of its [files] section made absolute, and an entry that
# points into rtl/ points into the copy instead. The proof must have passed on the original.
FORMAL_LIMIT = int(os.environ.get("MUTANT_FORMAL_LIMIT", "1200"))
FILES_ENTRY = re.compile(r"^(\s*(?:[\w!]+\s+)*[\w!]+:\s+)?(\S.*?)\s*$")


def formal_proof(test):
    proof, _, task = test.split(":", 1)[1].partition(":")
    return proof, task


def formal_script(proof, rtl):
    source = ROOT / "dv" / "formal" / f"{proof}.sby"
    lines = []
    section = None
    for text in source.read_text().splitlines():
        header = re.match(r"^\[(\w+)", text)
        if header:
            section = header.group(1)
        elif section == "files" and text.strip() and not text.lstrip().startswith("#"):
            match = FILES_ENTRY.match(text)
            prefix, entry = match.group(1) or "", match.group(2)
            *name, path = entry.split()
            resolved = (source.parent / path).resolve()
            if resolved.is_relative_to(ROOT / "rtl"):
                resolved = rtl / resolved.relative_to(ROOT / "rtl")
            text = prefix + " ".join(name + [str(resolved)])
        lines.append(text)
    return "\n".join(lines) + "\n"


def prove_formal(test, work):
    # A kill is a failed assertion with a counterexample trace. A cover task that misses a cover
    # point has none, and neither has an engine stopped by a limit.
    proof, task = formal_proof(test)
    if not (ROOT / "dv" / "formal" / f"{proof}.sby").exists():
        return "proof error (no such proof)"
    folder = work / "formal"
    shutil.rmtree(folder, ignore_errors=True)
    folder.mkdir(parents=True)
    (folder / f"{proof}.sby").write_text(formal_script(proof, work / "rtl"))
    args = ["sby", "-f", f"{proof}.sby"] + ([task] if task else [])
    status = command(args, dict(os.environ), folder / "proof.log", cwd=folder, cpu_limit=FORMAL_LIMIT,
                     whole=False)
    log = (folder / "proof.log").read_text(errors="replace")
    done = re.findall(r"DONE \((\w+), rc=\d+\)", log)
    if status is None:
        return "proof stopped by the wall-clock backstop"
    if not done:
        return "proof error (no result)"
    if any(result == "FAIL" for result in done):
        if re.search(r"(counterexample trace|Assert failed|failed assertion)", log):
            return "killed"
        return "proof failed without a counterexample"
    if all(result == "PASS" for result in done) and status == 0:
        return "not killed"
    worst = next(result for result in done if result != "PASS")
    return {"UNKNOWN": "proof undecided", "TIMEOUT": "proof timed out"}.get(worst, f"proof {worst.lower()}")


# ccache hits across the rows: every bench builds in a folder laid out as the repository, with
# the same relative paths, so that the C++ of a mutant differs from the original's only where the
# mutated module's code does. The headers are written just before the compile and are taken in
# as precompiled headers, which ccache caches only with this sloppiness. The top-level bench
# compiles each generated file on its own (OUTPUT_GROUPS=0), because Verilator otherwise joins its
# 64 MB of C++ into a few files, which nearly every mutant misses. The unit benches keep the joined
# files, which cost less for the table rows, whose mutants change most of the code.
SLOPPINESS = "pch_defines,time_macros,include_file_mtime,include_file_ctime"


def mutant_env(work):
    env = dict(os.environ, RTL_DIR="rtl", BUILD="out", COVERAGE="0", JOBS=BUILD_JOBS,
               OBJCACHE=os.environ.get("OBJCACHE") or shutil.which("ccache") or "")
    env["CASES"] = str(ROOT / os.environ.get("CASES", "build/cases"))
    sloppiness = os.environ.get("CCACHE_SLOPPINESS")
    env["CCACHE_SLOPPINESS"] = f"{sloppiness},{SLOPPINESS}" if sloppiness else SLOPPINESS
    env["CCACHE_BASEDIR"] = str(BUILD_ROOT)
    env["CCACHE_NOHASHDIR"] = "1"
    env["OUTPUT_GROUPS"] = "0"
    # picked up by the make that verilator starts for the c++ build
    env["MAKEFLAGS"] = f"OPT_FAST={OPT_FAST}" if OPT_FAST else ""
    return env


def lay_out(work):
    # Every other top-level entry of the repository is linked beside the copy of rtl/, because
    # benches read files such as the documentation's constant tables by their relative paths.
    # build/ is linked too, for the memory pool's locks and the model cases.
    shutil.rmtree(work, ignore_errors=True)
    shutil.copytree(ROOT / "rtl", work / "gold")
    shutil.copytree(work / "gold", work / "rtl")
    for entry in sorted(ROOT.iterdir()):
        if entry.name not in ("rtl", ".git"):
            (work / entry.name).symlink_to(entry)


def apply(row, work):
    # the original is copied too, so that a proof compares the mutant with the same revision
    lay_out(work)
    target = work / row["file"]
    lines = target.read_text().splitlines()
    hits = [i for i, text in enumerate(lines) if text.strip() == row["old"]]
    if not hits:
        return False
    index = min(hits, key=lambda i: abs(i + 1 - int(row["line"])))
    indent = lines[index][:len(lines[index]) - len(lines[index].lstrip())]
    lines[index] = indent + row["new"]
    target.write_text("\n".join(lines) + "\n")
    return True


def test_commands(test):
    # unit-<name>, unit-<name>:<test>[,<test>], top:<test>
    if test.startswith("unit-"):
        unit, _, names = test[len("unit-"):].partition(":")
        selected = [name for name in names.split(",") if name]
        return ["dv/unit/run.sh", unit, "--build-only"], ["dv/unit/run.sh", unit] + selected
    if test.startswith("top:"):
        name = test.split(":", 1)[1]
        return ["dv/run_top.sh", "--build-only"], ["dv/run_top.sh", name]
    return None


def bench_failed(work, test, output):
    # a kill is a failing verdict of the bench or a checker in the failed test's own log, never a
    # wall-clock time-out, a crash or a test that did not run
    if test.startswith("unit-"):
        unit = test[len("unit-"):].partition(":")[0]
        logs = [f"unit/{unit}/{name}_{seed}.log"
                for name, seed in re.findall(r"^FAIL (\w+) seed (\d+)", output, re.M)]
    else:
        logs = [f"top/logs/{name}.log" for name in re.findall(r"^FAIL (\w+): ", output, re.M)]
    for log in logs:
        path = work / "out" / log
        if path.exists() and FAILED.search(path.read_text(errors="replace")):
            return True
    return False


def bench(test):
    # the build that a test runs in: unit-<name> or top, or the proof of a formal: row
    if test.startswith("formal:"):
        return test
    return test.partition(":")[0] if test.startswith("unit-") else "top" if test.startswith("top:") else None


def warm(name, tests):
    # The original bench, built once with the flags of the mutant builds, fills ccache for them.
    # Each test named by a row then runs on it, because a row counts as killed only by a test
    # that passes on the original.
    LEDGER.cpu = 0.0
    work = BUILD_ROOT / f"original-{name.replace(':', '-')}"
    lay_out(work)
    if name.startswith("formal:"):
        verdict = prove_formal(name, work)
        return {"status": 0 if verdict == "not killed" else 1, "cpu": LEDGER.cpu, "verdict": verdict,
                "passing": {name} if verdict == "not killed" else set(), "tests": 1}
    env = mutant_env(work)
    status = command(test_commands(f"{name}:" if name.startswith("unit-") else "top:")[0], env,
                     work / "build.log", cwd=work)
    passing = set()
    for number, test in enumerate(tests):
        if status == 0 and command(test_commands(test)[1], env, work / f"run_{number}.log", cwd=work) == 0:
            passing.add(test)
    for folder in (work / "out").glob("**/obj"):
        shutil.rmtree(folder, ignore_errors=True)
    return {"status": status, "cpu": LEDGER.cpu, "passing": passing, "tests": len(tests)}


def run_one(row):
    LEDGER.cpu = 0.0
    result = run_row(row)
    result["cpu"] = LEDGER.cpu
    return result


def run_row(row):
    result = {"verdict": "", "build": 0.0, "test": 0.0}
    if row["test"].startswith("waived"):
        result["verdict"] = "waived"
        return result
    if row["test"] == "pending":
        result["verdict"] = "no test named"
        return result
    work = BUILD_ROOT / f"m{row['id']}"
    if not apply(row, work):
        result["verdict"] = "line gone"
        return result
    if row["test"].startswith("formal:"):
        result["verdict"] = prove_formal(row["test"], work)
        result["test"] = LEDGER.cpu
        return result
    if row["test"].startswith(("eqy:", "equiv:", "equiv-top:", "pdr:", "pdr-macros:")):
        prove = {"eqy": prove_equivalent, "equiv": prove_structural,
                 "equiv-top": prove_structural}.get(row["test"].split(":")[0],
                                                                         prove_from_reset)
        result["verdict"] = prove(row, work)
        result["test"] = LEDGER.cpu
        return result
    commands = test_commands(row["test"])
    if commands is None:
        result["verdict"] = "unknown test kind"
        return result
    build, test = commands
    env = mutant_env(work)

    status = command(build, env, work / "build.log", cwd=work)
    result["build"] = LEDGER.cpu
    if status != 0:
        result["verdict"] = "does not build" if status is not None else "build stopped by a limit"
    else:
        status = command(test, env, work / "run.log", cwd=work)
        result["test"] = LEDGER.cpu - result["build"]
        output = (work / "run.log").read_text(errors="replace")
        if status is None:
            result["verdict"] = "test stopped by a limit"
        elif status == 0:
            result["verdict"] = "SURVIVED"
        elif bench_failed(work, row["test"], output):
            result["verdict"] = "killed"
        else:
            result["verdict"] = "no verdict"

    # the logs stay, the objects go, because a top-level build takes about 200 MB
    for folder in (work / "out").glob("**/obj"):
        shutil.rmtree(folder, ignore_errors=True)
    return result


def notify(condition):
    with condition:
        condition.notify_all()


def cost(row):
    # longest first: top-level builds, then proofs, then the unit benches
    test = row["test"]
    return 0 if test.startswith("top:") else 1 if test.startswith(("eqy:", "equiv", "pdr", "formal:")) else 2


def run(selection):
    rows = [r for r in load() if not selection or r["unit"] in selection or r["id"] in selection]
    BUILD_ROOT.mkdir(parents=True, exist_ok=True)
    started = time.monotonic()
    order = sorted(range(len(rows)), key=lambda i: cost(rows[i]))
    benches = sorted({bench(r["test"]) for r in rows} - {None}, key=lambda name: name != "top")
    # The original builds go first. A worker then takes the first row whose bench is built, so
    # that no worker waits for a build that waits for memory.
    pending = [rows[i] for i in order]
    done = {}
    ready = threading.Condition()
    with ThreadPoolExecutor(max(1, WORKERS)) as pool:
        warming = {name: pool.submit(warm, name, sorted({r["test"] for r in rows if bench(r["test"]) == name}))
                   for name in benches}
        for future in warming.values():
            future.add_done_callback(lambda _: notify(ready))

        def next_row():
            with ready:
                while True:
                    if not pending:
                        return None
                    for row in pending:
                        name = bench(row["test"])
                        if name is None or warming[name].done():
                            pending.remove(row)
                            return row, name and row["test"] in warming[name].result()["passing"]
                    ready.wait()

        def worker():
            while (picked := next_row()) is not None:
                row, passing = picked
                if bench(row["test"]) and not passing:
                    failing = "proof" if row["test"].startswith("formal:") else "test"
                    done[id(row)] = {"verdict": f"{failing} does not pass on the original", "build": 0.0,
                                     "test": 0.0, "cpu": 0.0}
                else:
                    done[id(row)] = run_one(row)
                result = done[id(row)]
                print(f"row {row['id']} {result['verdict']}, {result['cpu']:.0f} s of cpu", flush=True)

        for future in [pool.submit(worker) for _ in range(max(1, WORKERS))]:
            future.result()
        warmed = {name: future.result() for name, future in warming.items()}
    done = {index: done[id(rows[index])] for index in range(len(rows))}
    warm_cpu = sum(w["cpu"] for w in warmed.values())
    for name in benches:
        status = warmed[name]["status"]
        if name.startswith("formal:"):
            verdict = "passes" if status == 0 else f"does not pass ({warmed[name]['verdict']})"
            print(f"original {name} {verdict}, cpu {warmed[name]['cpu']:.0f} s")
            continue
        print(f"original {name} {'built' if status == 0 else 'did not build'}, "
              f"{len(warmed[name]['passing'])} of {warmed[name]['tests']} named tests pass, "
              f"cpu {warmed[name]['cpu']:.0f} s")
    killed = waived = equivalent = by_pdr = by_yosys = 0
    for index, row in enumerate(rows):
        result = done[index]
        verdict = result["verdict"]
        killed += verdict == "killed"
        waived += verdict == "waived"
        equivalent += verdict == "equivalent"
        by_pdr += verdict == "equivalent" and row["test"].startswith("pdr")
        by_yosys += verdict == "equivalent" and row["test"].startswith(("equiv:", "equiv-top:"))
        test = "waived" if row["test"].startswith("waived") else row["test"]
        print(f"mutant {row['id']} {row['unit']} {row['file']}:{row['line']} {verdict} "
              f"build {result['build']:.0f} s test {result['test']:.0f} s of cpu {test}")
    row_cpu = sum(result.get("cpu", 0.0) for result in done.values())
    print(f"{len(rows)} rows in {time.monotonic() - started:.0f} s with {WORKERS} workers, "
          f"{row_cpu + warm_cpu:.0f} s of cpu ({warm_cpu:.0f} s of it in the original builds)")
    print(f"{waived} waived, listed with their reasons in {TABLE.relative_to(ROOT)}")
    # waivers past the requirements' limit fail the run
    over = max(0, waived - WAIVER_LIMIT)
    if over:
        print(f"{waived} waived rows are more than the requirements' limit of {WAIVER_LIMIT}")
    print(f"{equivalent - by_pdr - by_yosys} proved equivalent by eqy, {by_pdr} by SymbiYosys (abc pdr) "
          f"from reset, {by_yosys} by the equiv passes of Yosys")
    print(f"{killed + equivalent} passed, {len(rows) - killed - waived - equivalent + over} failed")
    return killed + waived + equivalent == len(rows) and not over


if __name__ == "__main__":
    if len(sys.argv) >= 5 and sys.argv[1] == "draw":
        draw(sys.argv[2], int(sys.argv[3]), sys.argv[4])
    elif len(sys.argv) >= 4 and sys.argv[1] == "fill":
        fill(sys.argv[2], int(sys.argv[3]))
    elif len(sys.argv) >= 3 and sys.argv[1] == "new":
        new_lines(sys.argv[2])
    elif len(sys.argv) >= 2 and sys.argv[1] == "run":
        sys.exit(0 if run(sys.argv[2:]) else 1)
    else:
        sys.exit(__doc__)
