#!/usr/bin/env python3
"""Proves the routed netlist of one unit against its RTL with eqcheck."""

import argparse
import re
import shutil
import subprocess
import time
from pathlib import Path

# Fill, decap and tap cells have no pins that carry logic
PHYSICAL_CELL_RE = re.compile(r"^\s*(FILLER\w*|DECAP\w*|TAPCELL\w*)\s+\S+\s*\([^;]*\);\s*$",
                              re.MULTILINE)
FINDING_KINDS_DONT_CARE = {"x", "undriven", "full_case", "parallel_case"}
MACRO_INSTANCE_RE = re.compile(r"^\s*(fake\w+)\s+\\(\S+)\s+\(", re.MULTILINE)
CELL_LIBS = ["AO", "INVBUF", "OA", "SIMPLE"]


def source_files(file_list):
    files = []
    for line in Path(file_list).read_text().splitlines():
        line = line.split("//", 1)[0].strip()
        if line:
            files.append(line)
    return files


def libraries(flow):
    lib_dir = Path(flow) / "platforms/asap7/lib/NLDM"
    libs = [lib_dir / f"asap7sc7p5t_{name}_RVT_SS_nldm_{'220122' if name == 'INVBUF' else '211120'}.lib.gz"
            for name in CELL_LIBS]
    libs.append(lib_dir / "asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib")
    libs += sorted(lib_dir.glob("fakeram7_*.lib")) + sorted(lib_dir.glob("fakeregfile_*.lib"))
    missing = [str(lib) for lib in libs if not lib.is_file()]
    if missing:
        raise SystemExit(f"missing Liberty files: {' '.join(missing)}")
    return [str(lib) for lib in libs]


def ref_instance(text, name):
    """The span of one macro instance of the reference and its read data net."""
    match = re.search(r"\n  fake\w+ \\" + re.escape(name) + r"\s+\((.*?)\n  \);", text, re.S)
    if not match:
        raise SystemExit(f"macro {name} not found in the reference")
    data = re.search(r"\.(rdata_out|rd_out)\(([^)]*)\)", match.group(1))
    if not data:
        raise SystemExit(f"macro {name} has no read data pin in the reference")
    return match.span(), data.group(2).strip()


def add_ports(text, ports):
    """Adds input ports, given as (name, width), to the one module of a netlist."""
    header_end = text.index(");")
    text = text[:header_end] + "".join(f", {name}" for name, _ in ports) + text[header_end:]
    body = text.index(";", header_end) + 1
    declarations = "".join(f"\n  input [{width - 1}:0] {name};" for name, width in ports)
    return text[:body] + declarations + text[body:]


def free_unpaired_macros(inputs, routed_text):
    """Macros that synthesis dropped because nothing reads them.

    The reference keeps every macro, so one that the netlist lacks has no
    partner and the check cannot answer. We cut such a macro out of the
    reference and give its read data to a new input, which the netlist also
    gets and never reads. A pass then holds for every value the macro could
    return, so the routed netlist still matches the RTL."""
    ref_path = inputs / "ref.v"
    text = ref_path.read_text()
    in_ref = {name for _, name in MACRO_INSTANCE_RE.findall(text)}
    in_net = {name for _, name in MACRO_INSTANCE_RE.findall(routed_text)}
    missing = sorted(in_ref - in_net)
    if not missing:
        return [], routed_text
    cuts = []
    for index, name in enumerate(missing):
        span, net = ref_instance(text, name)
        width = re.search(r"\n\s*wire \[(\d+):0\] " + re.escape(net) + r";", text)
        if not width:
            raise SystemExit(f"the read data of macro {name} has no declared width")
        cuts.append((span, net, f"dead_macro_data_{index}", int(width.group(1)) + 1))
    for span, net, port, _ in sorted(cuts, key=lambda cut: -cut[0][0]):
        text = text[:span[0]] + f"\n  assign {net} = {port};" + text[span[1]:]
    ports = [(port, width) for _, _, port, width in cuts]
    ref_path.write_text(add_ports(text, ports))
    return missing, add_ports(routed_text, ports)


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--unit", required=True)
    parser.add_argument("--dir", type=Path, required=True)
    parser.add_argument("--list", required=True)
    parser.add_argument("--flow", required=True)
    parser.add_argument("--budget", type=int, default=1800)
    parser.add_argument("--threads", type=int, default=4)
    parser.add_argument("--parameters", default="", help="NAME=VALUE settings of the unit")
    parser.add_argument("--control-rule-off", action="store_true",
                        help="leave out the check for pulses on clocks and clears")
    args = parser.parse_args()

    unit_dir = args.dir.resolve()
    work = unit_dir / "equiv"
    inputs = work / "in"
    if work.exists():
        shutil.rmtree(work)
    inputs.mkdir(parents=True)
    result_file = unit_dir / "equiv.txt"
    libs = libraries(args.flow)

    # Routed netlist without the physical cells
    routed = unit_dir / "flow/results/asap7" / args.unit / "base/6_final.v"
    if not routed.is_file():
        result_file.write_text(f"result error\nreason no routed netlist at {routed}\n")
        return
    text, removed = PHYSICAL_CELL_RE.subn("", routed.read_text())
    (inputs / "net.v").write_text(text)

    stages = unit_dir / "synth" / args.unit / "stages"
    if not stages.is_dir():
        result_file.write_text(f"result error\nreason no synthesis stages at {stages}\n")
        return
    shutil.copytree(stages, inputs / "stages")

    # Reference from the RTL
    started = time.monotonic()
    ref_command = ["gatesyn", "ref", "--top", args.unit, "-o", str(inputs / "ref.v"),
                   "--findings", str(inputs / "findings.txt")]
    for lib in libs:
        ref_command += ["--lib", lib]
    for parameter in args.parameters.split():
        ref_command += ["-G", parameter]
    ref_command += source_files(args.list)
    with open(work / "ref.log", "w") as log:
        status = subprocess.run(ref_command, stdout=log, stderr=subprocess.STDOUT,
                                cwd=Path.cwd()).returncode
    if status != 0 or not (inputs / "ref.v").is_file():
        result_file.write_text(f"result error\nreason reference failed with exit code {status}\n")
        return

    dead_macros, text = free_unpaired_macros(inputs, text)
    (inputs / "net.v").write_text(text)

    kinds = set()
    findings = inputs / "findings.txt"
    if findings.is_file():
        for line in findings.read_text().splitlines():
            if line.strip():
                kinds.add(line.split()[0])
    if "stop" in kinds:
        result_file.write_text("result error\nreason the reference was refused (stop)\n")
        return

    job = [
        "input_paths:",
        "  - ['in/ref.v', 'in/ref.v.boxes']",
        "  - ['in/net.v', 'in/ref.v.boxes']",
        f"verilog_design1_top: '{args.unit}'",
        f"verilog_design2_top: '{args.unit}'",
        "liberty_files: [" + ", ".join(f"'{lib}'" for lib in libs) + "]",
        "mode: replace",
        "golden_x: " + ("dont_care" if kinds & FINDING_KINDS_DONT_CARE else "free"),
        "coarse_cells: true",
        "clock: ['clk']",
        "hints: ['in/stages']",
        f"budget_wall_s: {args.budget}",
        f"threads: {args.threads}",
        "report_json: 'report.json'",
        "log_file: 'eqcheck.log'",
    ]
    if args.control_rule_off:
        job.append("control_rule: off")
    (work / "job.yaml").write_text("\n".join(job) + "\n")

    with open(work / "run.log", "w") as log:
        status = subprocess.run(["eqcheck", "--config", "job.yaml"], cwd=work, stdout=log,
                                stderr=subprocess.STDOUT).returncode
    seconds = time.monotonic() - started
    outcome = {0: "proved", 1: "not equivalent", 2: "no answer"}.get(status, "refused or failed")
    result_file.write_text(
        f"result {outcome}\nexit {status}\nseconds {seconds:.0f}\n"
        f"physical cells removed {removed}\nfindings {' '.join(sorted(kinds)) or 'none'}\n"
        f"control rule {'off' if args.control_rule_off else 'on'}\n"
        f"macros absent from the netlist, read data left free {len(dead_macros)}{(': ' + ' '.join(dead_macros)) if dead_macros else ''}\n")


if __name__ == "__main__":
    main()
