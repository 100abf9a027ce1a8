#!/usr/bin/env python3
# Golden comparison against the ISA simulator

import argparse
import os
import re
import shutil
import subprocess
import sys
from concurrent.futures import ThreadPoolExecutor

HERE = os.path.dirname(os.path.abspath(__file__))
ROOT = os.path.abspath(os.path.join(HERE, "..", ".."))
sys.path.insert(0, HERE)
import generate  # noqa: E402

VLEN_BYTES = generate.VLEN // 8
CROSS = "riscv64-unknown-elf-"
ISA = "rv64gcv_zvl256b_zve64d_zvfh_zvfbfmin_zvbb_zvkned_zicclsm"
MARCH = "rv64gcv_zvfh_zvfbfmin_zvbb_zvkned"
MEMORY = "0x80000000:0x100000"
VECTOR_CSRS = {0x008, 0x009, 0x00A, 0x00F, 0xC20, 0xC21, 0xC22}
MAX_REPORTS = 10



# Mixed programs of each later class: name prefix and first seed
LATER_MIXES = {
    "bitmanip": ("mix_later", 3001),
    "aes": ("mix_aes", 3101),
    "misaligned": ("mix_misaligned", 3201),
}


# Programs: name, mode, seed, classes, length (instructions per setting for a
# sweep), whether CI runs it and further generator options
def program_table(classes):
    older = [name for name in classes if name not in generate.LATER_BUILT]
    later = [name for name in classes if name in generate.LATER_BUILT]
    listing = ",".join(older)
    table = [(f"sweep_{name}", "sweep", 11 + index, name, 0, True, ()) for index, name in enumerate(generate.CLASSES)
             if name in classes]
    table += [(f"sweep_{name}_2", "sweep", 61 + index, name, 0, False, ())
              for index, name in enumerate(generate.CLASSES) if name in classes and name.startswith("fp")]
    table.append(("cases_half", "cases", 71, listing, 0, True, ()))
    table += [(f"mix_{seed}", "mix", seed, listing, 400, seed <= 1008, ()) for seed in range(1001, 1065)]
    table += [(f"long_{seed}", "mix", seed, listing, 3000, False, ()) for seed in range(2001, 2005)]

    # Sweep each later class with every one of its forms at every setting, and
    # mix each later class with the older ones, drawn four times as often.
    # A class with settings of its own takes every vl in its full sweep.
    for index, name in enumerate(later):
        options = ("--every-vl",) if name in generate.OWN_SWEEPS else ()
        table.append((f"sweep_{name}_all", "sweep", 81 + index, name, generate.LATER_BUILT[name], False, options))
    for name in later:
        prefix, first = LATER_MIXES[name]
        table += [(f"{prefix}_{seed}", "mix", seed, ",".join(older + [name] * 4), 400, False, ())
                  for seed in range(first, first + 8)]
    return table

LINKER_SCRIPT = f"""ENTRY(_start)
SECTIONS
{{
  . = 0x80000000;
  .text : {{ *(.text.init) *(.text*) }}
  . = 0x{generate.DATA_BASE:x};
  .data : {{ *(.data*) }}
  . = 0x{generate.DATA_BASE + generate.DATA_SIZE:x};
  .tohost : {{ *(.tohost) }}
}}
"""


def run(command, **options):
    return subprocess.run(command, check=True, capture_output=True, text=True, **options)


def find_simulator():
    path = os.environ.get("SPIKE")
    if path:
        return path
    try:
        from riscv._utils import find_spike_executable
        return find_spike_executable()
    except ImportError:
        return shutil.which("spike")


def check_tools():
    missing = []
    if not shutil.which(CROSS + "gcc"):
        missing.append("the compiler " + CROSS + "gcc")
    simulator = find_simulator()
    if not simulator or not os.path.exists(simulator):
        missing.append("the ISA simulator (Python package spike)")
    if not shutil.which("dtc"):
        missing.append("dtc, which the ISA simulator needs")
    if missing:
        sys.exit("golden: missing " + ", ".join(missing))
    return simulator


# Decode what the harness needs from an instruction word
def is_vector(insn):
    opcode = insn & 0x7F
    funct3 = insn >> 12 & 7
    if opcode in (0x57, 0x77):
        return True
    if opcode in (0x07, 0x27) and funct3 in (0, 5, 6, 7):
        return True
    return opcode == 0x73 and funct3 not in (0, 4) and insn >> 20 in VECTOR_CSRS


def is_fflags_read(insn):
    return insn & 0x7F == 0x73 and insn >> 12 & 7 in (1, 2, 3, 5, 6, 7) and insn >> 20 in (0x001, 0x003)


COMMIT = re.compile(r"^core\s+\d+: (\d) 0x([0-9a-f]+) \(0x([0-9a-f]+)\)(.*)$")
DISASSEMBLY = re.compile(r"^core\s+\d+: 0x([0-9a-f]+) \(0x[0-9a-f]+\) (.*)$")


class Step:
    def __init__(self, pc, insn, rs1, rs2, frm):
        self.pc, self.insn, self.rs1, self.rs2, self.frm = pc, insn, rs1, rs2, frm
        self.rd = None
        self.fflags_before = None
        self.vregs = {}
        self.csrs = {}
        self.text = ""


# Read the commit log into the vector steps and the memory writes
def parse_log(path):
    xregs = [0] * 32
    fregs = [0] * 32
    csrs = {"vl": 0, "vtype": 0, "vstart": 0, "vxsat": 0, "fflags": 0, "frm": 0}
    steps, stores, text, fflags_reads = [], [], {}, []
    core_fflags = None
    for line in open(path, errors="replace"):
        match = DISASSEMBLY.match(line)
        if match:
            text[int(match.group(1), 16)] = match.group(2).strip()
            continue
        match = COMMIT.match(line)
        if not match:
            continue
        pc, insn = int(match.group(2), 16), int(match.group(3), 16)
        tokens = match.group(4).split()
        step = None
        if len(match.group(3)) == 8 and is_vector(insn):
            scalar = fregs if insn & 0x7F == 0x57 and insn >> 12 & 7 == 5 else xregs
            step = Step(pc, insn, scalar[insn >> 15 & 31], xregs[insn >> 20 & 31], csrs["frm"])
            step.text = text.get(pc, "")
            step.fflags_before, core_fflags = core_fflags, None
            steps.append(step)
        index = 0
        while index < len(tokens):
            token = tokens[index]
            if re.fullmatch(r"x\d+", token):
                value = int(tokens[index + 1], 16)
                xregs[int(token[1:])] = value
                if step:
                    step.rd = value
                if is_fflags_read(insn):
                    fflags_reads.append((len(steps), value & 0x1F))
                index += 2
            elif re.fullmatch(r"f\d+", token):
                value = int(tokens[index + 1], 16)
                fregs[int(token[1:])] = value
                if step:
                    step.rd = value
                index += 2
            elif re.fullmatch(r"v\d+", token):
                value = int(tokens[index + 1], 16).to_bytes(VLEN_BYTES, "little")
                if step:
                    step.vregs[int(token[1:])] = value
                index += 2
            elif re.fullmatch(r"c\d+_\w+", token):
                name = token.split("_", 1)[1]
                value = int(tokens[index + 1], 16)
                if name in ("fcsr", "fflags") and not step:
                    core_fflags = value & 0x1F
                if name == "fcsr":
                    csrs["fflags"], csrs["frm"] = value & 0x1F, value >> 5 & 7
                elif name == "vcsr":
                    csrs["vxsat"] = value & 1
                elif name in csrs:
                    csrs[name] = value
                index += 2
            elif token == "mem":
                address = int(tokens[index + 1], 16)
                index += 2
                if index < len(tokens) and tokens[index].startswith("0x"):
                    digits = tokens[index][2:]
                    stores.append((address, int(digits, 16).to_bytes(len(digits) // 2, "little")))
                    index += 1
            else:
                index += 1
        if step:
            step.csrs = dict(csrs)
    return steps, stores, fflags_reads


# Generate, compile and run one program on the ISA simulator
def prepare(program, folder, simulator):
    name, mode, seed, classes, length, _, options = program
    source = os.path.join(folder, name + ".S")
    elf = os.path.join(folder, name + ".elf")
    log = os.path.join(folder, name + ".log")
    repeat = ["--repeat", str(length)] if mode == "sweep" and length else []
    run([sys.executable, os.path.join(HERE, "generate.py"), "--seed", str(seed), "--mode", mode,
         "--classes", classes, "--length", str(length), "--output", source] + repeat + list(options))
    run([CROSS + "gcc", f"-march={MARCH}", "-mabi=lp64d", "-nostdlib", "-nostartfiles",
         "-T", os.path.join(folder, "link.ld"), source, "-o", elf])
    data = os.path.join(folder, name + ".data")
    run([CROSS + "objcopy", "-O", "binary", "--only-section=.data", elf, data])
    simulation = subprocess.run([simulator, f"--isa={ISA}", f"-m{MEMORY}", "--log-commits", "-l", f"--log={log}", elf],
                                capture_output=True, text=True, timeout=120)
    if simulation.returncode != 0:
        trap = subprocess.run(["grep", "-m2", "-B2", "exception", log], capture_output=True, text=True).stdout
        raise RuntimeError(f"the ISA simulator exited with {simulation.returncode}\n{simulation.stderr}{trap}")
    steps, stores, fflags_reads = parse_log(log)
    image = open(data, "rb").read()

    # Write the replay file for the harness
    with open(os.path.join(folder, name + ".replay"), "w") as replay:
        for offset in range(0, len(image), 64):
            replay.write(f"mem {generate.DATA_BASE + offset:x} {image[offset:offset + 64].hex()}\n")
        replay.write(f"dump {generate.DATA_BASE:x} {generate.DATA_BASE + len(image):x}\n")
        for step in steps:
            replay.write(f"step {step.insn:08x} {step.rs1:x} {step.rs2:x} {step.frm:x}\n")
    return dict(steps=steps, stores=stores, image=image, fflags_reads=fflags_reads)


def read_result(path):
    responses, writes, memory = {}, {}, {}
    for line in open(path):
        fields = line.split()
        if fields[0] == "rsp":
            responses[int(fields[1])] = (int(fields[2]), int(fields[3], 16), int(fields[4], 16), int(fields[5]))
        elif fields[0] == "wr":
            writes.setdefault(int(fields[1]), []).append((int(fields[2]), int(fields[3], 16), bytes.fromhex(fields[4])))
        elif fields[0] == "mem":
            memory[int(fields[1], 16)] = bytes.fromhex(fields[2])
    return responses, writes, memory


# Compare the harness results of one program with the ISA simulator
def compare(name, expected, result_path, side="design"):
    problems = []

    def report(text):
        problems.append(text)

    if not os.path.exists(result_path):
        return [f"{name}: the {side} side wrote no results"]
    responses, writes, dumped = read_result(result_path)
    steps = expected["steps"]
    rtl = [bytearray(VLEN_BYTES) for _ in range(32)]
    rtl_known = [bytearray(VLEN_BYTES) for _ in range(32)]
    golden = [None] * 32
    rtl_fflags = rtl_vxsat = 0
    fflags_reads = list(expected["fflags_reads"])

    for index, step in enumerate(steps):
        label = f"step {index} (0x{step.pc:x} {step.text or hex(step.insn)})"
        response = responses.get(index)
        if response is None:
            report(f"{label}: no response from the {side}")
            continue
        kind, scalar, fflags, vxsat = response

        # Check the response and the scalar result
        if kind == 2:
            report(f"{label}: the {side} trapped, the ISA simulator did not")
        opcode, funct3 = step.insn & 0x7F, step.insn >> 12 & 7
        is_vset = opcode == 0x57 and funct3 == 7
        want = step.csrs["vl"] if is_vset else step.rd
        if want is not None:
            if kind != 1 or scalar != want:
                report(f"{label}: scalar result 0x{scalar:x} (kind {kind}), ISA simulator 0x{want:x}")

        # Check the flags the core accumulates, from where the program last set them
        if step.fflags_before is not None:
            rtl_fflags = step.fflags_before
        rtl_fflags |= fflags
        rtl_vxsat |= vxsat
        csr = step.insn >> 20
        writes_csr = funct3 in (1, 5) or step.insn >> 15 & 31
        if opcode == 0x73 and csr in (0x009, 0x00F) and writes_csr:
            rtl_vxsat = step.csrs["vxsat"]
        if rtl_fflags != step.csrs["fflags"]:
            report(f"{label}: fflags 0x{rtl_fflags:x}, ISA simulator 0x{step.csrs['fflags']:x}")
            rtl_fflags = step.csrs["fflags"]
        if rtl_vxsat != step.csrs["vxsat"]:
            report(f"{label}: vxsat {rtl_vxsat}, ISA simulator {step.csrs['vxsat']}")
            rtl_vxsat = step.csrs["vxsat"]
        while fflags_reads and fflags_reads[0][0] == index + 1:
            if fflags_reads[0][1] != rtl_fflags:
                report(f"{label}: fflags read 0x{fflags_reads[0][1]:x}, {side} accumulated 0x{rtl_fflags:x}")
            fflags_reads.pop(0)

        # Apply the register writes of both sides and compare what they touched
        touched = set(step.vregs)
        for eg, enables, data in writes.get(index, []):
            register, offset = eg // 2, 16 * (eg % 2)
            touched.add(register)
            for byte in range(16):
                if enables >> byte & 1:
                    rtl[register][offset + byte] = data[byte]
                    rtl_known[register][offset + byte] = 1
        for register, value in step.vregs.items():
            golden[register] = value
        for register in sorted(touched):
            if golden[register] is None:
                continue
            differ = [byte for byte in range(VLEN_BYTES)
                      if rtl_known[register][byte] and rtl[register][byte] != golden[register][byte]]
            if differ:
                design_value = bytes(reversed(rtl[register])).hex()
                golden_value = bytes(reversed(golden[register])).hex()
                report(f"{label}: v{register} differs in bytes {differ[0]} to {differ[-1]}: {side} "
                       f"{design_value}, ISA simulator {golden_value}")
                rtl[register][:] = golden[register]

    # Compare the final memory
    memory = bytearray(expected["image"])
    for address, value in expected["stores"]:
        offset = address - generate.DATA_BASE
        if 0 <= offset < len(memory):
            memory[offset:offset + len(value)] = value
    seen = bytearray(len(memory))
    for address, chunk in dumped.items():
        offset = address - generate.DATA_BASE
        seen[offset:offset + len(chunk)] = chunk
    differ = [offset for offset in range(len(memory)) if seen[offset] != memory[offset]]
    if differ:
        report(f"final memory differs in {len(differ)} bytes, first at 0x{generate.DATA_BASE + differ[0]:x}: "
               f"{side} 0x{seen[differ[0]]:02x}, ISA simulator 0x{memory[differ[0]]:02x}")
    extra = len(responses) - len(steps)
    if extra:
        report(f"{extra} more responses than vector instructions")
    return [f"{name}: {text}" for text in problems]


# Replay the programs on the reference model alone and compare it with the
# ISA simulator, which checks the model and the flow before the design has them
def replay_on_model(build, folder, programs, expected):
    driver = os.path.join(build, "model_replay")
    model = os.path.join(ROOT, "dv", "model")
    sources = [os.path.join(model, name) for name in sorted(os.listdir(model))
               if name.endswith(".cpp") and not re.search(r"^int main", open(os.path.join(model, name)).read(), re.M)]
    print("golden: building the reference model replay", flush=True)
    run(["g++", "-std=c++17", "-O2", "-I" + model, os.path.join(HERE, "model_replay.cpp")] + sources + ["-o", driver])
    failures = 0
    for name, *_ in programs:
        result = os.path.join(folder, name + ".result")
        replay = subprocess.run([driver, os.path.join(folder, name + ".replay"), result], capture_output=True,
                                text=True)
        problems = [f"{name}: {line}" for line in replay.stdout.splitlines() if line.startswith("model_replay: step ")]
        if replay.returncode not in (0, 1):
            problems.append(f"{name}: the model replay failed: {replay.stderr.strip()}")
        problems += compare(name, expected[name], result, "model")
        if problems:
            failures += 1
            print(f"golden: FAIL {name} on the model, {len(problems)} differences")
            for line in problems[:MAX_REPORTS]:
                print("  " + line)
        else:
            print(f"golden: PASS {name} on the model, {len(expected[name]['steps'])} instructions match")
    print(f"golden: {len(programs) - failures} passed, {failures} failed against the ISA simulator on the model")
    return 1 if failures else 0


def main():
    parser = argparse.ArgumentParser(description="Run generated programs on the ISA simulator and the design.")
    parser.add_argument("build", help="build folder")
    parser.add_argument("--harness", help="build folder of the harness (default: BUILD/tb)")
    parser.add_argument("--set", choices=("ci", "full"), default="ci")
    parser.add_argument("--classes", default=",".join(generate.BUILT + list(generate.LATER_BUILT)),
                        help="instruction classes to sweep and mix (default: those built)")
    parser.add_argument("--model", action="store_true",
                        help="replay on the reference model alone, in place of the design")
    parser.add_argument("names", nargs="*", help="programs to run (default: the whole set)")
    arguments = parser.parse_intermixed_args()

    simulator = check_tools()
    build = os.path.abspath(arguments.build)
    folder = os.path.join(build, "programs")
    os.makedirs(folder, exist_ok=True)
    with open(os.path.join(folder, "link.ld"), "w") as script:
        script.write(LINKER_SCRIPT)

    classes = arguments.classes.split(",")
    unknown = [name for name in classes if name not in generate.CLASSES]
    if unknown:
        sys.exit(f"golden: unknown class {', '.join(unknown)}")
    table = program_table(classes)
    programs = [p for p in table if arguments.set == "full" or p[5]]
    if arguments.names:
        programs = [p for p in table if p[0] in arguments.names]
    print(f"golden: {len(programs)} programs, ISA simulator {simulator}", flush=True)

    # Build and run every program on the ISA simulator
    expected = {}
    with ThreadPoolExecutor(max_workers=int(os.environ.get("JOBS") or len(os.sched_getaffinity(0)))) as pool:
        futures = {p[0]: pool.submit(prepare, p, folder, simulator) for p in programs}
        for name, future in futures.items():
            try:
                expected[name] = future.result()
            except subprocess.CalledProcessError as error:
                print(f"golden: {name}: {' '.join(error.cmd[:2])} failed\n{error.stderr[-2000:]}")
                sys.exit(1)
            except subprocess.TimeoutExpired:
                print(f"golden: {name}: the ISA simulator timed out")
                sys.exit(1)
            except RuntimeError as error:
                print(f"golden: {name}: {error}")
                sys.exit(1)
            print(f"golden: {name}: {len(expected[name]['steps'])} vector instructions", flush=True)

    if arguments.model:
        sys.exit(replay_on_model(build, folder, programs, expected))

    # Replay every program through the design
    test_list = os.path.join(build, "golden_tests.txt")
    with open(test_list, "w") as listing:
        for name, _, seed, *_ in programs:
            replay = os.path.join(folder, name + ".replay")
            result = os.path.join(folder, name + ".result")
            if os.path.exists(result):
                os.remove(result)
            listing.write(f"{name} --golden {replay} --golden-result {result} --seed {seed}\n")
    environment = dict(os.environ, TEST_LIST=test_list)
    harness_folder = os.path.abspath(arguments.harness or os.path.join(build, "tb"))
    runner = os.path.join(ROOT, "dv", "tb", "run_tests.sh")
    harness = subprocess.run([runner, harness_folder], env=environment)

    # Compare each program with the ISA simulator
    failures = 0
    for name, *_ in programs:
        problems = compare(name, expected[name], os.path.join(folder, name + ".result"))
        log = os.path.join(harness_folder, "logs", name + ".log")
        checked = os.path.exists(log) and "[tb] PASS" in open(log, errors="replace").read()
        if not checked and not problems:
            print(f"golden: {name} matches the ISA simulator, but the harness failed against the reference model "
                  f"(see {log})")
        if problems:
            failures += 1
            print(f"golden: FAIL {name}, {len(problems)} differences")
            for line in problems[:MAX_REPORTS]:
                print("  " + line)
        else:
            print(f"golden: PASS {name}, {len(expected[name]['steps'])} instructions match")
    print(f"golden: {len(programs) - failures} passed, {failures} failed against the ISA simulator")
    if harness.returncode != 0:
        print("golden: the harness reported failures")
    sys.exit(1 if failures or harness.returncode else 0)


if __name__ == "__main__":
    main()
