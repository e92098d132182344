#!/usr/bin/env python3
"""Proves rows of mutants.tsv equivalent to the unchanged RTL, with eqy from
any state (eqy/ID*.eqy) or with a bounded check from reset (eqy/ID*.reset)."""

import argparse
import configparser
import json
import shutil
import subprocess
import sys
from pathlib import Path

HERE = Path(__file__).resolve().parent
ROOT = HERE.parent.parent
sys.path.insert(0, str(HERE))
from draw import read_table  # noqa: E402
from run import apply_row  # noqa: E402


def proof_files(row):
    """The row's proof files: ID.eqy and ID_NAME.eqy, ID.reset and ID_NAME.reset."""
    folder = HERE / "eqy"
    found = []
    for suffix in ("eqy", "reset"):
        found += sorted(folder.glob(f"{row['id']}.{suffix}")) + sorted(folder.glob(f"{row['id']}_*.{suffix}"))
    return found


def prove(row, root, out, jobs, timeout):
    """Runs every proof file of the row, each in its own folder, and returns
    (passed, reason). Every file must pass."""
    files = proof_files(row)
    if not files:
        return False, "no proof file in dv/mutants/eqy"
    for proof in files:
        work = out / proof.stem
        if proof.suffix == ".eqy":
            passed, reason = prove_eqy(row, root, proof, work, jobs, timeout)
        else:
            passed, reason = prove_reset(row, root, proof, work, timeout)
        print(f"  {proof.name}: {'proved' if passed else 'not proved'}" + (f" ({reason})" if reason else ""))
        if not passed:
            return False, f"{proof.name}: {reason}"
    return True, ""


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
        return False, f"{row['file']}:{row['line']} no longer reads '{row['old']}'"

    shutil.copy2(proof, work / "proof.eqy")
    command = ["eqy", "-f", "-j", str(jobs), "-d", "eqy", "proof.eqy"]
    try:
        with open(work / "eqy.log", "w") as log:
            result = subprocess.run(command, cwd=work, stdin=subprocess.DEVNULL, stdout=log,
                                    stderr=subprocess.STDOUT, timeout=timeout)
    except FileNotFoundError:
        return False, "eqy is not installed"
    except subprocess.TimeoutExpired:
        return False, f"no answer within {timeout} s"
    text = (work / "eqy.log").read_text()
    if result.returncode == 0 and "Successfully proved designs equivalent" in text:
        return True, ""
    return False, f"eqy exit {result.returncode}, see {work / 'eqy.log'}"


# Bounded check from reset. Both designs are in reset in step 0 and get the
# same inputs ever after, and registers without a reset start at zero in both.
# The check asserts that the outputs agree in every step from 1 up to the
# depth, an output named in care only while its condition holds (a write
# address while its enable is high), and that every register agrees from step
# SETTLE on. Two machines in
# the same state with the same inputs stay equal, so this proves the outputs
# equal for ever after a reset. A later reset starts the same argument again,
# so the reset input is held high after step 0. The outputs of step 0 are not
# compared: the whole block is in reset then, so every register that sees
# them takes its reset value, and the memories' write enables come from
# registers that are in reset. A reset value that reaches an output
# combinationally (a write address beside a low enable) differs only there.
# The RTL is Verilog-2005, so Yosys's own reader takes it. read_slang gives
# the local variables of a function called in two places two drivers.
READ = "read_verilog -I {tree}/rtl/include {files}\n{params}hierarchy -top {top}"
PREPARE = "hierarchy -top {top}\nproc\nflatten\nmemory -nomap\nmemory_map\nopt_clean\n"


def prove_reset(row, root, proof, work, timeout):
    config = configparser.ConfigParser()
    config.read(proof)
    spec = config["reset"]
    top = spec["top"]
    files = spec["files"].split()
    params = "".join(f"chparam -set {item.replace('=', ' ')} {top}\n" for item in spec.get("params", "").split())
    settle = int(spec["settle"])
    depth = int(spec.get("depth", str(settle + 2)))
    if work.exists():
        shutil.rmtree(work)
    work.mkdir(parents=True)
    if not trees(root, work, row):
        return False, f"{row['file']}:{row['line']} no longer reads '{row['old']}'"

    def read(tree):
        return READ.format(tree=tree, files=" ".join(f"{tree}/{name}" for name in files), top=top,
                           params=params)

    # port list of the top, for the wrapper
    script = read("gold") + "\nproc\nwrite_json ports.json\n"
    (work / "ports.ys").write_text(script)
    result = subprocess.run(["yosys", "-q", "ports.ys"], cwd=work, stdin=subprocess.DEVNULL,
                            capture_output=True, text=True)
    if result.returncode != 0:
        return False, "yosys could not read the design: " + result.stderr.strip()[-300:]
    ports = json.loads((work / "ports.json").read_text())["modules"][top]["ports"]
    inputs = [(name, len(port["bits"])) for name, port in ports.items()
              if port["direction"] == "input" and name not in ("clk", "rst_n")]
    outputs = [(name, len(port["bits"])) for name, port in ports.items() if port["direction"] == "output"]
    if "clk" not in ports or "rst_n" not in ports:
        return False, f"{top} has no clk and rst_n"
    care = dict(item.split("=", 1) for item in spec.get("care", "").split())
    unknown = sorted(set(care) - {name for name, _ in outputs})
    if unknown:
        return False, "care names no output " + ", ".join(unknown)

    lines = ["module reset_check (", "    input wire clk" + "".join(
        f",\n    input wire [{width - 1}:0] {name}" for name, width in inputs), ");",
             "  reg started = 1'b0;", "  reg [7:0] step = 8'd0;", "  wire state_differs;",
             "  always @(posedge clk) begin", "    started <= 1'b1;",
             "    if (step != 8'hff) step <= step + 1'b1;", "  end"]
    for design in ("gold", "gate"):
        lines += [f"  wire [{width - 1}:0] {design}_{name};" for name, width in outputs]
        connections = [".clk(clk)", ".rst_n(started)"] + [f".{port}({port})" for port, _ in inputs]
        connections += [f".{port}({design}_{port})" for port, _ in outputs]
        lines.append(f"  {design} u_{design} (" + ", ".join(connections) + ");")
    connections = [".in_clk(clk)", ".in_rst_n(started)"] + [f".in_{port}({port})" for port, _ in inputs]
    lines.append("  miter_state u_state (" + ", ".join(connections + [".trigger(state_differs)"]) + ");")
    lines.append("  always @(*) begin")
    for name, _ in outputs:
        condition = f"started && ({care[name]})" if name in care else "started"
        lines.append(f"    if ({condition}) assert (gold_{name} == gate_{name});")
    lines += [f"    if (step >= {settle}) assert (!state_differs);", "  end", "endmodule", ""]
    (work / "reset_check.v").write_text("\n".join(lines))

    steps = []
    for name in ("gold", "gate"):
        steps += ["design -reset", read(name), PREPARE.format(top=top).strip(), f"rename {top} {name}",
                  f"design -stash {name}_design"]
    steps += ["design -copy-from gold_design -as gold gold", "design -copy-from gate_design -as gate gate",
              "copy gold gold_state", "copy gate gate_state", "expose -dff gold_state gate_state",
              "miter -equiv -flatten gold_state gate_state miter_state",
              "delete gold_state gate_state",
              "read_verilog -formal reset_check.v", "hierarchy -top reset_check", "proc", "flatten",
              "setundef -zero -init -undriven"]
    sby = ["[options]", "mode bmc", f"depth {depth}", "", "[engines]", "smtbmc yices", "", "[script]"]
    sby += steps + ["", "[files]", "gold", "gate", "reset_check.v", ""]
    (work / "reset.sby").write_text("\n".join(sby))
    try:
        with open(work / "sby.log", "w") as log:
            result = subprocess.run(["sby", "-f", "reset.sby"], cwd=work, stdin=subprocess.DEVNULL,
                                    stdout=log, stderr=subprocess.STDOUT, timeout=timeout)
    except FileNotFoundError:
        return False, "sby is not installed"
    except subprocess.TimeoutExpired:
        return False, f"no answer within {timeout} s"
    status = work / "reset" / "status"
    text = status.read_text().strip() if status.is_file() else ""
    if result.returncode == 0 and text.startswith("PASS"):
        return True, ""
    return False, f"sby exit {result.returncode} {text}, see {work / 'sby.log'}"


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("ids", nargs="+", help="rows to prove")
    parser.add_argument("--table", type=Path, default=HERE / "mutants.tsv")
    parser.add_argument("--root", type=Path, default=ROOT)
    parser.add_argument("--out", type=Path, default=ROOT / "build" / "equiv")
    parser.add_argument("--jobs", type=int, default=4)
    parser.add_argument("--timeout", type=int, default=1800)
    args = parser.parse_args()
    root = args.root.resolve()

    _, rows = read_table(args.table)
    known = {row["id"]: row for row in rows}
    missing = [name for name in args.ids if name not in known]
    if missing:
        print("error: no row " + ", ".join(missing))
        return 1

    failed = 0
    for name in args.ids:
        passed, reason = prove(known[name], root, args.out.resolve(), args.jobs, args.timeout)
        print(f"{'equivalent' if passed else 'not proved':11} {name}" + (f": {reason}" if reason else ""))
        failed += not passed
    print(f"{len(args.ids) - failed} passed, {failed} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
