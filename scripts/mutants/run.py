#!/usr/bin/env python3
"""Run mutants against their tests."""

import argparse
import concurrent.futures
import os
import re
import shutil
import subprocess
import sys

# Test commands come from the Makefile, which takes them from the tool include
UNIT_BUILD = os.environ.get("MUTANT_UNIT_BUILD", "")
UNIT_COMMAND = os.environ.get("MUTANT_UNIT_TEST", "")
TOP_COMMAND = os.environ.get("MUTANT_TOP_TEST", "")
HERE = os.path.dirname(os.path.abspath(__file__))

# Elaborate the whole copy in slang, which takes seconds, and let the test's
# own build show that the part it runs compiles. A Verilator lint of each
# copy was dropped, because it cost about 80 CPU seconds a mutant.
ELAB_COMMAND = (f"{HERE}/../flatten_f.sh rtl/kdy_vpu.f > flat.f && "
                "slang --quiet -Irtl/include -f flat.f --top kdy_vpu")


def read_table(path):
    rows = []
    for line in open(path):
        if line.startswith("#") or not line.strip():
            continue
        ident, unit, kind, file, number, old, new, test = line.rstrip("\n").split("\t")
        rows.append(dict(id=ident, unit=unit, kind=kind, file=file, line=int(number),
                         old=old, new=new, test=test))
    return rows


def apply(row, root):
    path = os.path.join(root, row["file"])
    lines = open(path).read().split("\n")
    # Find the drawn text nearest its recorded line, as the file may have moved
    hits = [i for i, text in enumerate(lines) if text == row["old"]]
    if not hits:
        return False
    index = min(hits, key=lambda i: abs(i + 1 - row["line"]))
    lines[index] = row["new"]
    open(path, "w").write("\n".join(lines))
    return True


# Prove a faulted module equal to the original with a miter and a SAT proof
# over all its inputs; the module must have no submodules
PROOF_SCRIPT = """read_verilog -Irtl/include {gold}
prep -top {module}
rename {module} gold
design -stash gold
read_verilog -Irtl/include {file}
prep -top {module}
rename {module} gate
design -stash gate
design -copy-from gold -as gold gold
design -copy-from gate -as gate gate
miter -equiv -flatten -make_assert gold gate miter
hierarchy -top miter
tee -o proof.log sat -verify -prove-asserts miter
"""


def prove(row, root):
    module = os.path.splitext(os.path.basename(row["file"]))[0]
    script = PROOF_SCRIPT.format(gold=os.path.abspath(row["file"]), module=module, file=row["file"])
    with open(os.path.join(root, "proof.ys"), "w") as handle:
        handle.write(script)
    result = subprocess.run(["yosys", "-q", "-s", "proof.ys"], cwd=root, capture_output=True,
                            text=True, timeout=900)
    with open(os.path.join(root, "yosys.log"), "w") as log:
        log.write(result.stdout + result.stderr)
    proof = os.path.join(root, "proof.log")
    text = open(proof).read() if os.path.exists(proof) else ""
    if result.returncode == 0 and "SUCCESS" in text:
        return row, "proved equal"
    return row, "not proved"


# Prove a faulted module equal to the original over time. The modules of
# its own folder are flattened into it, and the other units' modules are
# boxes, which are paired by instance name once their inputs are proved equal.
# Registers are paired by name, and every other internal name is hidden, so
# that only ports and registers are compared.
SEQ_DEPTH = 2

SEQ_READ = """read_verilog -defer -lib -I{root}/rtl/include {boxes}
read_verilog -defer -I{root}/rtl/include {own}
prep -flatten -top {module}
memory_map
opt_clean
tee -q -o {name}_ports.log select -list x:*
rename -hide w:* x:* %d t:$*ff* %co1:+[Q] w:* %i %d
async2sync
rename {module} {name}
design -stash {name}
"""

SEQ_LOAD = """design -copy-from gold =*
design -copy-from gate -as gate gate
equiv_make {options} -blacklist unpaired.txt gold gate equiv
hierarchy -top equiv
"""

SEQ_STEP = """equiv_struct
equiv_simple -seq {depth}
equiv_induct -ignore-unknown-cells -seq {depth}
tee -o equiv_status.log equiv_status
"""

# The induction shows only that the copies stay together once the compared
# points have agreed for SEQ_DEPTH cycles. This run shows that they agree
# from a reset onwards, with every register starting at zero in both copies.
SEQ_BASE = """tee -o base_sat.log sat -verify -prove-asserts -set-init-zero -set-at 1 rst_ni 0 -seq {steps} -ignore_unknown_cells equiv
"""


def yosys(root, name, script):
    with open(os.path.join(root, name + ".ys"), "w") as handle:
        handle.write(script)
    try:
        result = subprocess.run(["yosys", "-q", "-s", name + ".ys"], cwd=root,
                                capture_output=True, text=True, timeout=900)
    except subprocess.TimeoutExpired:
        return None
    with open(os.path.join(root, name + ".log"), "w") as log:
        log.write(result.stdout + result.stderr)
    return result.returncode


def read_design(row, root, name):
    files = subprocess.run([f"{HERE}/../flatten_f.sh", "rtl/kdy_vpu.f"], cwd=root,
                           capture_output=True, text=True, check=True).stdout.split()
    folder = os.path.dirname(row["file"]) + "/"
    own = [os.path.join(root, f) for f in files if f.startswith(folder)]
    boxes = [os.path.join(root, f) for f in files if not f.startswith(folder)]
    module = os.path.splitext(os.path.basename(row["file"]))[0]
    return SEQ_READ.format(root=root, boxes=" ".join(boxes), own=" ".join(own), module=module,
                           name=name)


def prove_seq(row, root):
    read = read_design(row, os.path.abspath("."), "gold") + read_design(row, os.path.abspath(root), "gate")
    unpaired = []

    # Unpair each register that the induction leaves open, and try again
    for attempt in range(1, 6):
        with open(os.path.join(root, "unpaired.txt"), "w") as handle:
            handle.write("".join(name + "\n" for name in unpaired))
        code = yosys(root, "equiv", read + SEQ_LOAD.format(options="") + SEQ_STEP.format(depth=SEQ_DEPTH))
        if code is None:
            return row, "wall-clock time-out"
        status = os.path.join(root, "equiv_status.log")
        if code != 0 or not os.path.exists(status):
            return row, "not proved"
        text = open(status).read()
        if "Equivalence successfully proven" in text:
            break
        names = set(re.findall(r"Unproven \$equiv \S+: \\(\S+)_gold\b", text))
        ports = {line.strip().split("/")[-1] for line in open(os.path.join(root, "gold_ports.log"))}
        print(f"mutant {row['id']}: attempt {attempt} leaves open {' '.join(sorted(names))}", flush=True)
        # An open port is a difference
        if not names or names & ports:
            return row, "not proved"
        unpaired += sorted(names)
    else:
        return row, "not proved"
    if not unpaired:
        return row, "proved equal"

    # Check the first cycles from a reset, with the unpaired registers left out
    code = yosys(root, "base", read + SEQ_LOAD.format(options="-make_assert") +
                 SEQ_BASE.format(steps=SEQ_DEPTH + 2))
    if code is None:
        return row, "wall-clock time-out"
    base = os.path.join(root, "base_sat.log")
    if code == 0 and os.path.exists(base) and "SUCCESS" in open(base).read():
        return row, "proved equal"
    return row, "not proved"


def run(row, build, timeout):
    if row["test"].startswith("waived:"):
        return row, "waived"
    root = os.path.join(build, row["id"])
    shutil.rmtree(root, ignore_errors=True)
    os.makedirs(root)
    for folder in ("rtl", "dv"):
        shutil.copytree(folder, os.path.join(root, folder))
    if not apply(row, root):
        return row, "line gone"
    if row["test"] == "proved:miter":
        return prove(row, root)
    if row["test"] == "proved:equiv":
        return prove_seq(row, root)
    elab = subprocess.run(["bash", "-c", ELAB_COMMAND], cwd=root, capture_output=True, text=True)
    if elab.returncode != 0:
        with open(os.path.join(root, "build.log"), "w") as log:
            log.write(elab.stdout + elab.stderr)
        return row, "build error"
    kind, name = row["test"].split(":")
    # Build the unit testbench on its own, so that a compile error is never
    # taken for a failing test
    if kind == "unit":
        build = subprocess.run(["bash", "-c", UNIT_BUILD.format(name=name)], cwd=root,
                               capture_output=True, text=True)
        if build.returncode != 0:
            with open(os.path.join(root, "build.log"), "w") as log:
                log.write(build.stdout + build.stderr)
            return row, "build error"
    # A top-level row runs the whole list, or only the tests it names
    if kind == "unit":
        command = UNIT_COMMAND.format(name=name)
    elif name == "all":
        command = TOP_COMMAND
    else:
        command = TOP_COMMAND + " " + name.replace(",", " ")
    try:
        result = subprocess.run(["bash", "-c", command], cwd=root, capture_output=True,
                                text=True, timeout=timeout)
    except subprocess.TimeoutExpired:
        return row, "wall-clock time-out"
    with open(os.path.join(root, "test.log"), "w") as log:
        log.write(result.stdout + result.stderr)
    if "FAIL build" in result.stdout:
        return row, "build error"
    if result.returncode == 0:
        return row, "survived"
    if kind == "unit":
        return row, "killed"

    # Only a failed test of the list is a kill, never an error of the runner
    killers = re.findall(r"^FAIL  (\S+)", result.stdout, re.M)
    if not killers:
        return row, "not run: " + (result.stdout.strip().splitlines() or ["no output"])[-1]
    return row, "killed by " + ",".join(killers)


def main():
    for name, value in (("MUTANT_UNIT_BUILD", UNIT_BUILD), ("MUTANT_UNIT_TEST", UNIT_COMMAND),
                        ("MUTANT_TOP_TEST", TOP_COMMAND)):
        if not value:
            print(f"mutants: {name} is not set")
            return 1
    parser = argparse.ArgumentParser()
    parser.add_argument("table")
    parser.add_argument("--units", default="")
    parser.add_argument("--ids", default="")
    parser.add_argument("--build", default="build/mutants")
    parser.add_argument("--jobs", type=int, default=len(os.sched_getaffinity(0)))
    parser.add_argument("--timeout", type=int, default=900, help="wall-clock seconds of a row's test")
    args = parser.parse_args()
    units = set(args.units.split(",")) if args.units else None
    ids = set(args.ids.split(",")) if args.ids else None
    rows = [r for r in read_table(args.table)
            if (units is None or r["unit"] in units) and (ids is None or r["id"] in ids)]
    print(f"mutants: running {len(rows)} of the table's rows, {args.jobs} at a time", flush=True)
    failures = 0
    waived = 0
    proved = 0

    # Start the proofs first, because they take longest, then the rows of the
    # top-level list, and let the unit rows fill the gaps at the end
    rank = {"proved": 0, "top": 1}
    order = sorted(rows, key=lambda r: rank.get(r["test"].split(":")[0], 2))
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        futures = [pool.submit(run, row, args.build, args.timeout) for row in order]
        for future in concurrent.futures.as_completed(futures):
            row, outcome = future.result()
            print(f"mutant {row['id']} {row['unit']} {row['file']}:{row['line']} "
                  f"({row['test']}): {outcome}", flush=True)
            if outcome == "waived":
                waived += 1
            elif outcome == "proved equal":
                proved += 1
            elif not outcome.startswith("killed"):
                failures += 1
    print(f"mutants: {len(rows) - failures - waived - proved} killed, "
          f"{proved} proved equal, {waived} waived, {failures} not")
    # At most two rows may be waived, each with its reason in the README
    return 1 if failures or waived > 2 else 0


if __name__ == "__main__":
    sys.exit(main())
