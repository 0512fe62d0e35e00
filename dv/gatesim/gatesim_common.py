"""Netlist parsing and tool steps shared by the gate-level scripts."""
import os
import re
import shutil
import signal
import subprocess
import sys
from pathlib import Path

HERE = Path(__file__).resolve().parent
KEYWORDS = {"module", "primitive", "input", "output", "inout", "wire", "reg", "assign", "endmodule", "supply0", "supply1"}
SIMULATORS = ("icarus", "verilator")


def fail(message):
    sys.exit(f"gatesim: {message}")


def netlist_ports(text, top):
    body = re.search(rf"^module {re.escape(top)}\s*\(.*?^endmodule", text, re.S | re.M)
    if not body:
        fail(f"no module {top} in the netlist")
    found = re.findall(r"^\s*(input|output)\s+(?:wire\s+)?(?:\[(\d+):0\]\s+)?(\w+)\s*;", body[0], re.M)
    if not found:
        fail(f"no ports parsed from module {top}")
    return found


def macro_models(text):
    """Our RAM macro models, only those the netlist instantiates."""
    return [path for path in sorted(HERE.glob("fake*.v")) if re.search(rf"^\s*{path.stem}\s", text, re.M)]


def check_models(text, sources):
    """Fails on a cell type of the netlist that no source defines."""
    for path in sources:
        if not path.is_file():
            fail(f"missing cell model {path}")
    defined = set(re.findall(r"^\s*(?:module|primitive)\s+(\w+)", text, re.M))
    for path in sources:
        defined |= set(re.findall(r"^\s*(?:module|primitive)\s+(\w+)", path.read_text(errors="replace"), re.M))
    used = set(re.findall(r"^\s*([A-Za-z_]\w*)\s+(?:\\\S+|[A-Za-z_]\w*)\s*\(", text, re.M)) - KEYWORDS
    missing = sorted(used - defined)
    if missing:
        shown = ", ".join(missing[:8]) + (f" and {len(missing) - 8} more" if len(missing) > 8 else "")
        fail(f"no model for cell {shown}")


def filtered_copies(script, sources, out):
    """Copies of the sources written into out by one of this folder's filter scripts, at build time."""
    command = [sys.executable, str(HERE / script), "--out", str(out)] + [str(path) for path in sources]
    run = subprocess.run(command, capture_output=True, text=True)
    if run.returncode:
        fail(f"{script} exit {run.returncode}: {run.stderr.strip()}")
    return [out / path.name for path in sources]


def strip_specify(cells, out):
    """The platform's cell models without specify blocks."""
    return filtered_copies("strip_specify.py", cells, out)


def zero_start(sources, out):
    """The netlist and cell models with every flop starting at zero, as the netlist and the list of cells."""
    copies = filtered_copies("zero_start.py", sources, out)
    return copies[0], copies[1:]


def limit_memory(gigabytes):
    if not gigabytes:
        return None
    import resource

    size = int(gigabytes * 2**30)
    return lambda: resource.setrlimit(resource.RLIMIT_AS, (size, size))


def run_step(name, command, build, timeout, memory=None, log=None, env=None):
    """Runs one tool step in its own process group, with its peak memory and wall time measured.

    A step that runs past its time is killed with all of its children, so a stuck
    compiler does not outlive the target.
    """
    report = build / f"{name}.time"
    report.unlink(missing_ok=True)
    timer = shutil.which("time", path="/usr/bin")
    wrapped = ([timer, "-v", "-o", str(report)] if timer else []) + [str(part) for part in command]
    output = open(log, "w") if log else subprocess.PIPE
    process = subprocess.Popen(
        wrapped,
        stdout=output,
        stderr=subprocess.STDOUT,
        text=True,
        start_new_session=True,
        preexec_fn=limit_memory(memory),
        env=env,
    )
    try:
        stdout, _ = process.communicate(timeout=timeout)
    except subprocess.TimeoutExpired:
        os.killpg(process.pid, signal.SIGKILL)
        process.wait()
        fail(f"{name} timed out after {timeout} s (GATESIM_TIMEOUT)")
    finally:
        if log:
            output.close()
    if log:
        stdout = Path(log).read_text(errors="replace")
    print(f"  {name}: {measurement(report)}")
    if process.returncode:
        tail = "\n".join(stdout.strip().splitlines()[-15:])
        limit = f", address space limited to {memory} GB" if memory else ""
        fail(f"{name} exit {process.returncode}{limit}{', see ' + str(log) if log else ''}\n{tail}")
    return stdout


def measurement(report):
    if not report.is_file():
        return "not measured (no /usr/bin/time)"
    text = report.read_text()
    peak = re.search(r"Maximum resident set size \(kbytes\): (\d+)", text)
    wall = re.search(r"Elapsed \(wall clock\) time \(h:mm:ss or m:ss\): ([\d:.]+)", text)
    user = re.search(r"User time \(seconds\): ([\d.]+)", text)
    system = re.search(r"System time \(seconds\): ([\d.]+)", text)
    if not peak or not wall or not user or not system:
        return f"not measured (unparsed {report.name})"
    seconds = 0.0
    for part in wall[1].split(":"):
        seconds = seconds * 60 + float(part)
    processor = float(user[1]) + float(system[1])
    return f"{seconds:.1f} s wall, {processor:.1f} s CPU, {int(peak[1]) / 1024:.0f} MB peak"
