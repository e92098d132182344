#!/usr/bin/env python3
"""Proves rows of mutants.tsv equivalent to the unchanged RTL, with eqy from
any state (eqy/ID*.eqy), with Yosys's equiv passes (eqy/ID*.equiv) or with a
check from reset (eqy/ID*.reset)."""

import argparse
import configparser
import json
import shutil
import subprocess
import sys
import time
from concurrent.futures import ThreadPoolExecutor
from pathlib import Path

HERE = Path(__file__).resolve().parent
ROOT = HERE.parent.parent
sys.path.insert(0, str(HERE))
from draw import find_line, read_table  # noqa: E402
from run import apply_row  # noqa: E402

PROVED, NOT_PROVED, ERROR = "proved", "NOT PROVED", "ERROR"


def proof_files(row):
    """The row's proof files: ID.eqy, ID.equiv and ID.reset, each also as
    ID_NAME.SUFFIX."""
    folder = HERE / "eqy"
    found = []
    for suffix in ("eqy", "equiv", "reset"):
        found += sorted(folder.glob(f"{row['id']}.{suffix}")) + sorted(folder.glob(f"{row['id']}_*.{suffix}"))
    return found


def line_error(row, root):
    """Why the row's old text is not at its line, or None when it is."""
    path = root / row["file"]
    number = find_line(path, row)
    if number is None:
        return f"{row['file']}:{row['line']} no longer reads the old text, so the row leaves the table"
    if number != int(row["line"]):
        return f"the old text moved to {row['file']}:{number}: run python3 dv/mutants/draw.py --relocate"
    return None


def prove(row, root, out, jobs, timeout):
    """Runs every proof file of the row, each in its own folder, and returns
    (verdict, reason). Every file must pass."""
    problem = line_error(row, root)
    if problem:
        return ERROR, problem
    files = proof_files(row)
    if not files:
        return ERROR, "no proof file in dv/mutants/eqy"
    if row["status"].startswith("equivalent:"):
        listed = {Path(item.strip()).name for item in row["status"].split(":", 1)[1].split(",")}
        if listed != {proof.name for proof in files}:
            return ERROR, "the status names other proof files than dv/mutants/eqy holds"
    for proof in files:
        work = out / row["id"] / proof.stem
        if proof.suffix == ".eqy":
            verdict, reason = prove_eqy(row, root, proof, work, jobs, timeout)
        elif proof.suffix == ".equiv":
            verdict, reason = prove_equiv(row, root, proof, work, timeout)
        else:
            verdict, reason = prove_builds(row, root, proof, work, timeout)
        if verdict != PROVED:
            return verdict, f"{proof.name}: {reason}"
    return PROVED, ", ".join(proof.name for proof in files)


def trees(root, work, row):
    """gold is the tree as it stands, gate the same tree with the row applied."""
    shutil.copytree(root / "rtl", work / "gold" / "rtl")
    shutil.copytree(root / "rtl", work / "gate" / "rtl")
    return apply_row(work / "gate", row)


def prove_eqy(row, root, proof, work, jobs, timeout):
    """eqy compares the two designs partition by partition, from any state."""
    if work.exists():
        shutil.rmtree(work)
    work.mkdir(parents=True)
    if not trees(root, work, row):
        return ERROR, f"{row['file']}:{row['line']} no longer reads '{row['old']}'"

    shutil.copy2(proof, work / "proof.eqy")
    command = ["eqy", "-f", "-j", str(jobs), "-d", "eqy", "proof.eqy"]
    try:
        with open(work / "eqy.log", "w") as log:
            result = subprocess.run(command, cwd=work, stdin=subprocess.DEVNULL, stdout=log,
                                    stderr=subprocess.STDOUT, timeout=timeout)
    except FileNotFoundError:
        return ERROR, "eqy is not installed"
    except subprocess.TimeoutExpired:
        return ERROR, f"no answer within {timeout} s"
    text = (work / "eqy.log").read_text()
    if result.returncode == 0 and "Successfully proved designs equivalent" in text:
        return PROVED, ""
    verdict = NOT_PROVED if "* Failed to prove equivalence" in text else ERROR
    return verdict, f"eqy exit {result.returncode}, see {work / 'eqy.log'}"


# Yosys's own equivalence passes on the whole flattened module: registers are
# paired by name, equiv_simple proves each output and register input from the
# paired registers, and equiv_induct proves what is left by induction. This
# is a proof from any state, for rows that change logic but no register.
def prove_equiv(row, root, proof, work, timeout):
    config = configparser.ConfigParser()
    config.read(proof)
    spec = config["equiv"]
    top = spec["top"]
    files = spec["files"].split()
    params = "".join(f"chparam -set {item.replace('=', ' ')} {top}\n" for item in spec.get("params", "").split())
    reader = spec.get("reader", "verilog")
    if reader not in ("verilog", "slang") or (reader == "slang" and params):
        return ERROR, f"reader {reader} is neither verilog nor slang without params"
    if work.exists():
        shutil.rmtree(work)
    work.mkdir(parents=True)
    if not trees(root, work, row):
        return ERROR, f"{row['file']}:{row['line']} no longer reads '{row['old']}'"
    steps = []
    for name in ("gold", "gate"):
        read = READ_SLANG if reader == "slang" else READ
        steps += ["design -reset", read.format(tree=name, files=" ".join(f"{name}/{item}" for item in files),
                                               top=top, params=params), PREPARE.format(top=top).strip()]
        if reader == "slang":
            steps.append("check -assert")
        steps += [f"rename {top} {name}", f"design -stash {name}_design"]
    steps += ["design -copy-from gold_design -as gold gold", "design -copy-from gate_design -as gate gate",
              "equiv_make gold gate equiv", "hierarchy -top equiv", "async2sync", "equiv_simple -seq 2",
              "equiv_induct -seq 2", "equiv_status -assert"]
    (work / "equiv.ys").write_text("\n".join(steps) + "\n")
    try:
        with open(work / "yosys.log", "w") as log:
            result = subprocess.run(["yosys", "equiv.ys"], cwd=work, stdin=subprocess.DEVNULL, stdout=log,
                                    stderr=subprocess.STDOUT, timeout=timeout)
    except subprocess.TimeoutExpired:
        return ERROR, f"no answer within {timeout} s"
    text = (work / "yosys.log").read_text()
    if result.returncode == 0 and " and 0 are unproven." in text:
        return PROVED, ""
    verdict = NOT_PROVED if "unproven $equiv cells" in text else ERROR
    return verdict, f"yosys exit {result.returncode}, see {work / 'yosys.log'}"


# Check from reset. Both designs are in reset in step 0 and get the same
# inputs ever after, so the reset input is held high after step 0. A register
# without a reset in both designs starts at any value, the same in both, and
# one that has a reset in only one design starts free in the other. The check
# asserts that the outputs agree from step 1 on, an output named in care only
# while its condition holds (a write address while its enable is high), and
# that every register agrees in every step, or from step SETTLE on where the
# file gives one. An excluded register is held to the relation instead.
# k-induction or ABC's dprove proves this for ever, and a later reset starts
# the same argument again. With a settle step, an induction of SETTLE + 1
# steps closes, because two designs with equal registers and the same
# next-state logic stay equal. The outputs of step 0 are not compared: the
# whole block is in reset then, so every register that sees them takes its
# reset value, and the memories' write enables come from registers that are
# in reset. A reset value that reaches an output combinationally (a write
# address beside a low enable) differs only there.
# The RTL is Verilog-2005, so Yosys's own reader takes it. read_slang gives
# the local variables of a function called in two places two drivers.
READ = "read_verilog -I {tree}/rtl/include {files}\n{params}hierarchy -top {top}"
# With reader = slang, an .equiv proof reads the RTL with read_slang. Yosys's
# own reader spent more than 20 minutes in proc_dlatch on the loops of the
# output scheduler's combinational blocks, where read_slang takes seconds.
# check -assert then fails the proof on a net with two drivers.
READ_SLANG = "read_slang -I {tree}/rtl/include {files} --top {top}\nhierarchy -top {top}"
# Wires driven by registers without a reset only. A wire that a reset
# register also drives is left out, because assuming it equal in reset would
# contradict a fault that changes that reset value and pass every proof.
UNRESET = "t:$dff t:$dffe %u %co1:+[Q] w:* %i t:$adff* t:$aldff* %u t:$dffsr* %u t:$sdff* %u %co1:+[Q] %d"
PREPARE = "hierarchy -top {top}\nproc\nflatten\nmemory -nomap\nmemory_map\nopt_clean\n"


# A .reset file may add sections named [reset NAME], each another build of
# the same proof: its keys replace those of [reset] (params = TRACKS_PER_LANE=2
# proves the row at two tracks a lane). Every build must pass.
def prove_builds(row, root, proof, work, timeout):
    config = configparser.ConfigParser()
    config.read(proof)
    if "reset" not in config:
        return ERROR, "no [reset] section"
    builds = [name for name in config.sections() if name.startswith("reset")]
    for build in builds:
        spec = dict(config["reset"], **config[build])
        folder = work if build == "reset" else work.with_name(f"{work.name}_{build.split(None, 1)[-1]}")
        verdict, reason = prove_reset(row, root, spec, folder, timeout)
        if verdict != PROVED:
            return verdict, f"[{build}] {reason}"
    return PROVED, ""


def prove_reset(row, root, spec, work, timeout):
    top = spec["top"]
    files = spec["files"].split()
    params = "".join(f"chparam -set {item.replace('=', ' ')} {top}\n" for item in spec.get("params", "").split())
    mode = spec.get("mode", "prove")
    unknown = sorted(set(spec) - {"top", "files", "params", "mode", "settle", "depth", "exclude", "relation", "care",
                                  "shared", "engine"})
    if unknown:
        return ERROR, "unknown key " + ", ".join(unknown)
    if spec.get("shared", "0") not in ("0", "1"):
        return ERROR, "shared is neither 0 nor 1"
    settle = int(spec.get("settle", "0"))
    depth = int(spec.get("depth", str(settle + 1)))
    exclude = spec.get("exclude", "").split()
    if mode != "prove":
        return ERROR, f"mode {mode}: a bounded check proves nothing, so only mode prove runs"
    if work.exists():
        shutil.rmtree(work)
    work.mkdir(parents=True)
    if not trees(root, work, row):
        return ERROR, f"{row['file']}:{row['line']} no longer reads '{row['old']}'"

    def prepare(tree, name):
        """Commands that read one design, flatten it, make every register an
        output and name it gold or gate."""
        return ["design -reset", READ.format(tree=tree, files=" ".join(f"{tree}/{item}" for item in files),
                                             top=top, params=params), PREPARE.format(top=top).strip(),
                f"write_json {name}_ports.json", f"select -write {name}_unreset.txt {UNRESET}",
                f"expose -dff {top}/w:*", f"rename {top} {name}"]

    # ports of both designs, before and after the registers were exposed
    ports, registers, unreset = {}, {}, {}
    for name in ("gold", "gate"):
        script = "\n".join(prepare(name, name) + [f"write_json {name}.json"]) + "\n"
        (work / f"{name}_ports.ys").write_text(script)
        result = subprocess.run(["yosys", "-q", f"{name}_ports.ys"], cwd=work, stdin=subprocess.DEVNULL,
                                capture_output=True, text=True)
        if result.returncode != 0:
            return ERROR, "yosys could not read the design: " + result.stderr.strip()[-300:]
        ports[name] = json.loads((work / f"{name}_ports.json").read_text())["modules"][top]["ports"]
        exposed = json.loads((work / f"{name}.json").read_text())["modules"][name]["ports"]
        registers[name] = {port: len(value["bits"]) for port, value in exposed.items() if port not in ports[name]}
        unreset[name] = {line.strip().split("/", 1)[1] for line in (work / f"{name}_unreset.txt").open()}
    if "clk" not in ports["gold"] or "rst_n" not in ports["gold"]:
        return ERROR, f"{top} has no clk and rst_n"
    if set(registers["gold"]) != set(registers["gate"]):
        return ERROR, "the two designs have different registers: " + ", ".join(
            sorted(set(registers["gold"]) ^ set(registers["gate"])))
    missing = [item for item in exclude if item not in registers["gold"]]
    if missing:
        return ERROR, "exclude names no register: " + ", ".join(missing)
    inputs = [(name, len(port["bits"])) for name, port in ports["gold"].items()
              if port["direction"] == "input" and name not in ("clk", "rst_n")]
    outputs = [name for name, port in ports["gold"].items() if port["direction"] == "output"]
    care = dict(item.split("=", 1) for item in spec.get("care", "").split())
    unknown = sorted(set(care) - set(outputs))
    if unknown:
        return ERROR, "care names no output " + ", ".join(unknown)

    # Wires of the wrapper are numbered, because register names of a
    # flattened design hold dots. Narrower signals are zero-extended in the
    # comparison, so a register that gains an upper bit must keep it at 0.
    signals = {}
    lines = ["module reset_check (", "    input wire clk" + "".join(
        f",\n    input wire [{width - 1}:0] {name}" for name, width in inputs), ");",
             "  reg started = 1'b0;", "  reg [7:0] step = 8'd0;",
             "  always @(posedge clk) begin", "    started <= 1'b1;",
             "    if (step != 8'hff) step <= step + 1'b1;", "  end"]
    for design in ("gold", "gate"):
        widths = {name: len(ports[design][name]["bits"]) for name in outputs}
        widths.update(registers[design])
        connections = [".clk(clk)", ".rst_n(started)"] + [f".{port}({port})" for port, _ in inputs]
        for index, (name, width) in enumerate(sorted(widths.items())):
            wire = f"{design}_{index}"
            signals[(design, name)] = wire
            lines.append(f"  wire [{width - 1}:0] {wire};")
            connections.append(f".\\{name} ({wire})")
        lines.append(f"  {design} u_{design} (" + ", ".join(connections) + ");")
    # A relation names registers and outputs as gold_NAME and gate_NAME, and
    # the step counter as step.
    relation = spec.get("relation", "")
    for (design, signal), wire in sorted(signals.items(), key=lambda item: -len(item[0][1])):
        relation = relation.replace(f"{design}_{signal}", wire)
    lines.append("  always @(*) begin")
    for name in sorted(unreset["gold"] & unreset["gate"] & {name for _, name in signals}):
        lines.append(f"    if (!started) assume ({signals[('gold', name)]} == {signals[('gate', name)]});")
    for name in outputs:
        condition = care.get(name, "1'b1")
        for design in ("gold", "gate"):
            condition = condition.replace(f"{design}_", f"{design}__")
        for (design, signal), wire in sorted(signals.items(), key=lambda item: -len(item[0][1])):
            condition = condition.replace(f"{design}__{signal}", wire)
        lines.append(f"    if (started && ({condition})) assert ({signals[('gold', name)]} == {signals[('gate', name)]});")
    # With shared on, the registers and the relation are also compared in
    # step 0, where both designs sit in reset. The equalities then hold
    # without a condition, so the solver can merge the two copies of the
    # unchanged logic instead of comparing them. Without it, the induction
    # of rft_pqual had no answer after five minutes.
    shared = spec.get("shared", "0") == "1"
    always = "1'b1" if shared else "started"
    for name in sorted(registers["gold"]):
        if name in exclude and relation:
            continue
        check = f"started && step >= {settle}" if settle and name not in exclude else always
        lines.append(f"    if ({check}) assert ({signals[('gold', name)]} == {signals[('gate', name)]});")
    if relation:
        lines.append(f"    if ({always}) assert ({relation});")
    # Induction starts in any state. The counter can only be 0 before the
    # first step, and the designs leave a reset in their reset state.
    lines.append("    assert (started == (step != 8'd0));")
    lines += ["  end", "endmodule", ""]
    (work / "reset_check.v").write_text("\n".join(lines))

    steps = []
    for name in ("gold", "gate"):
        steps += prepare(name, name) + [f"design -stash {name}_design"]
    steps += ["design -copy-from gold_design -as gold gold", "design -copy-from gate_design -as gate gate",
              "read_verilog -formal reset_check.v", "hierarchy -top reset_check", "proc", "flatten",
              "setundef -zero -undriven"]
    engine = spec.get("engine", "smtbmc yices")
    if engine == "abc dprove":
        return prove_dprove(steps, work, timeout)
    sby = ["[options]", "mode prove", f"depth {depth}", "", "[engines]", engine, "", "[script]"]
    sby += steps + ["", "[files]", "gold", "gate", "reset_check.v", ""]
    (work / "reset.sby").write_text("\n".join(sby))
    try:
        with open(work / "sby.log", "w") as log:
            result = subprocess.run(["sby", "-f", "reset.sby"], cwd=work, stdin=subprocess.DEVNULL,
                                    stdout=log, stderr=subprocess.STDOUT, timeout=timeout)
    except FileNotFoundError:
        return ERROR, "sby is not installed"
    except subprocess.TimeoutExpired:
        return ERROR, f"no answer within {timeout} s"
    status = work / "reset" / "status"
    text = status.read_text().strip() if status.is_file() else ""
    if result.returncode == 0 and text.startswith("PASS"):
        return PROVED, ""
    verdict = NOT_PROVED if text.startswith(("FAIL", "UNKNOWN")) else ERROR
    return verdict, f"sby exit {result.returncode} {text}, see {work / 'sby.log'}"


# ABC's dprove on the same wrapper, prepared as SymbiYosys prepares a model
# for its abc engines. It finds the registers that agree in both designs and
# merges them (signal correspondence) before it proves every assertion from
# the initial state, which is the reset step. SymbiYosys has no dprove engine,
# so the script runs Yosys and ABC itself. This is a complete proof, and it
# takes seconds on rft_agc, where the smtbmc induction had no answer.
DPROVE_PREP = """async2sync
chformal -assume -early
opt_clean
formalff -setundef -clk2ff -ff2anyinit -hierarchy
chformal -live -fair -cover -remove
opt_clean
setundef -undriven -anyseq
opt -fast
opt_clean
delete */t:$print
formalff -assume
flatten
setundef -undriven -anyseq
setattr -unset keep
delete -output
opt -full
techmap
opt -fast
memory_map -formal
formalff -clk2ff -ff2anyinit
simplemap
dffunmap
aigmap
opt_clean
write_aiger -I -B -zinit -no-startoffset design.aig
"""


def prove_dprove(steps, work, timeout):
    (work / "dprove.ys").write_text("\n".join(steps) + "\n" + DPROVE_PREP)
    try:
        with open(work / "dprove.log", "w") as log:
            result = subprocess.run(["yosys", "-q", "dprove.ys"], cwd=work, stdin=subprocess.DEVNULL, stdout=log,
                                    stderr=subprocess.STDOUT, timeout=timeout)
            if result.returncode != 0:
                return ERROR, f"yosys exit {result.returncode}, see {work / 'dprove.log'}"
            result = subprocess.run(["yosys-abc", "-c", "read_aiger design.aig; fold; strash; dprove"], cwd=work,
                                    stdin=subprocess.DEVNULL, stdout=log, stderr=subprocess.STDOUT,
                                    timeout=timeout)
    except FileNotFoundError as error:
        return ERROR, f"{error.filename} is not installed"
    except subprocess.TimeoutExpired:
        return ERROR, f"no answer within {timeout} s"
    text = (work / "dprove.log").read_text()
    if result.returncode == 0 and "Networks are equivalent" in text:
        return PROVED, ""
    failed = ("Networks are not equivalent", "NOT EQUIVALENT", "UNDECIDED")
    verdict = NOT_PROVED if any(item in text for item in failed) else ERROR
    return verdict, f"yosys-abc exit {result.returncode}, see {work / 'dprove.log'}"


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("ids", nargs="*", help="rows to prove")
    parser.add_argument("--all", action="store_true", help="every row whose status is equivalent")
    parser.add_argument("--table", type=Path, default=HERE / "mutants.tsv")
    parser.add_argument("--root", type=Path, default=ROOT)
    parser.add_argument("--out", type=Path, default=ROOT / "build" / "equiv")
    parser.add_argument("--jobs", type=int, default=4, help="rows proved at once, or eqy's jobs")
    parser.add_argument("--timeout", type=int, default=1800, help="seconds for each proof file")
    args = parser.parse_args()
    root = args.root.resolve()

    _, rows = read_table(args.table)
    known = {row["id"]: row for row in rows}
    missing = [name for name in args.ids if name not in known]
    if missing:
        print("error: no row " + ", ".join(missing))
        return 1
    names = list(args.ids)
    if args.all:
        names += [row["id"] for row in rows if row["status"].startswith("equivalent:") and row["id"] not in names]
    if not names:
        print("error: no row to prove")
        return 1

    def run(name, jobs):
        start = time.monotonic()
        verdict, reason = prove(known[name], root, args.out.resolve(), jobs, args.timeout)
        print(f"{verdict:10} {name} {time.monotonic() - start:5.0f} s  {reason}", flush=True)
        return verdict

    # Rows without an eqy file run one per job. eqy rows then run one at a
    # time with every job, because eqy splits a design into thousands of small
    # partitions and one row alone would otherwise hold the run for minutes.
    uses_eqy = {name: any(proof.suffix == ".eqy" for proof in proof_files(known[name])) for name in names}
    start = time.monotonic()
    with ThreadPoolExecutor(max_workers=max(1, args.jobs)) as pool:
        verdicts = list(pool.map(lambda name: run(name, 1), [name for name in names if not uses_eqy[name]]))
    verdicts += [run(name, max(1, args.jobs)) for name in names if uses_eqy[name]]
    proved = verdicts.count(PROVED)
    print(f"equiv: {proved} of {len(names)} rows proved, {verdicts.count(NOT_PROVED)} not proved, "
          f"{verdicts.count(ERROR)} errors, in {time.monotonic() - start:.0f} s")
    return 0 if proved == len(names) else 1


if __name__ == "__main__":
    sys.exit(main())
