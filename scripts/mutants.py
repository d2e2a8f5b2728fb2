#!/usr/bin/env python3
"""Draw one-line RTL mutants into dv/mutants/mutants.csv, or run them on copies of the repository."""

import argparse
import csv
import hashlib
import os
import re
import shutil
import signal
import subprocess
import sys
import tempfile
import time
from concurrent.futures import ThreadPoolExecutor
from pathlib import Path

ROOT = Path(__file__).resolve().parent.parent
TABLE = ROOT / "dv/mutants/mutants.csv"
WORK = ROOT / "build/mutants"
NOTICE = "# deliberate test bugs: each row is applied to a copy of the RTL, never to the product"
COLUMNS = ["id", "unit", "file", "line", "kind", "operator", "old", "new", "test", "status"]
SEED = "mirach-bist mutants"
GENERATED = {"rtl/prpg/mbst_phase_pkg.sv"}
# rows that are not run: proved equivalent, waived, or drawn on a line that is gone
SETTLED = ("equivalent", "waived", "gone")

# the unit test that must fail for each unit's mutants
TESTS = {
    "bira": "dv/unit/bira/test_bira.py",
    "boot": "dv/unit/boot/test_boot.py",
    "clk": "dv/unit/clk/test_clk.py",
    "dump": "dv/unit/dump/test_dump.py",
    "fault": "dv/unit/fault/test_fault.py",
    "march": "dv/unit/march/test_march.py",
    "osc": "dv/unit/osc/test_osc.py",
    "part": "dv/unit/part/test_part.py",
    "prpg": "dv/unit/prpg/test_prpg.py::test_prpg",
    "regs": "dv/unit/regs/test_regs.py",
    "resp": "dv/unit/resp/test_resp.py::test_resp",
    "sched": "dv/unit/sched_model/test_sched_model.py dv/unit/sched/test_sched_smoke.py",
    "jtag": "dv/unit/jtag/test_jtag.py",
}

# Fixed operator list. A binary operator only matches after an operand, so
# reduction and unary forms are left alone.
OPERAND = r"(?<=[\w)\]}])(\s*)"
OPERATORS = [
    ("eq-to-ne", r"(?<![=!<>])==(?!=)", "!="),
    ("ne-to-eq", r"!=(?!=)", "=="),
    ("lt-to-le", r"(?<![<])<(?![<=])", "<="),
    ("le-to-lt", r"(?<![<])<=", "<"),
    ("gt-to-ge", r"(?<![>=-])>(?![>=])", ">="),
    ("ge-to-gt", r"(?<![>])>=", ">"),
    ("and-to-or", r"&&", "||"),
    ("or-to-and", r"\|\|", "&&"),
    ("bitand-to-bitor", OPERAND + r"&(?![&=])", r"\1|"),
    ("bitor-to-bitand", OPERAND + r"\|(?![|=])", r"\1&"),
    ("xor-to-or", OPERAND + r"\^(?![~=])", r"\1|"),
    ("plus-to-minus", OPERAND + r"\+(?![+:=])", r"\1-"),
    ("minus-to-plus", OPERAND + r"-(?![-:>=])", r"\1+"),
    ("shl-to-shr", r"(?<![<])<<(?![<=])", ">>"),
    ("shr-to-shl", r"(?<![>])>>(?![>=])", "<<"),
    ("drop-not", r"!(?=[\w(])", ""),
    ("drop-invert", r"~(?=[\w(])", ""),
    ("one-to-zero", r"1'b1", "1'b0"),
    ("zero-to-one", r"1'b0", "1'b1"),
    ("fill-zero-to-one", r"(?<!\w)'0(?!\w)", "'1"),
    ("fill-one-to-zero", r"(?<!\w)'1(?!\w)", "'0"),
]

CONTROL_STEMS = re.compile("|".join("""
    state valid ready handshake busy done start stop enable count timer timeout expire running
    pending active grant stall full empty level ptr tail wait abort retry last first finish idle
    fire clear push pop accept respond select prescale left remaining limit want free credit owner
    phase window session index addr strobe update shift pulse event commit release issue access
    hit bypass inflight fetch discard settle delay taken close need slot stored mode policy rst
    write mapped debounce holdoff used written blocked skip switch sample moved clamp open unload
    absorb reserv weight pick cancel dispatch lost dead round turn
""".split()))
CONTROL_WORDS = set("""
    en sel we re run end op pc row col tests load loaded loading arm armed hold lock locked ack
    req request head key cnt
""".split())
HANDSHAKE_WORDS = set("""
    state valid ready req grant ack push pop empty full busy issue access accept start done ptr
    pointer count timer enable en expired timeout
""".split())
DECLARATION = re.compile(
    r"\s*(logic|bit|int|integer|localparam|parameter|genvar|typedef|wire|reg|input|output|inout|"
    r"import|function|[\w:]*_[te])\b"
)
SELECT = r"\s*\[(?:[^\[\]]|\[[^\[\]]*\])*\]"
LVALUE = r"(\{[^}]*\}|[A-Za-z_][\w.]*(?:" + SELECT + r")*(?:\.\w+(?:" + SELECT + r")*)*)"
ASSIGNMENT = re.compile(r"(\s*(assign\s+)?)" + LVALUE + r"\s*(<=|=)(?!=)")
CASE_LABEL = re.compile(r"\s*([\w']+(\s*,\s*[\w']+)*)\s*:(?!:)\s*(?=\S)")
CONDITION = re.compile(r"\s*(end\s+)?(else\s+)?(if|unique\s+case|priority\s+case|case)\s*\(")
CONTINUES = ("&&", "||", "&", "|", "^", "+", "-", "?", "(", ",", "=", "<", ">", "!", "~", "{")


# candidate lines
def unit_files():
    for listing in sorted(ROOT.glob("rtl/*/*.f")):
        unit = listing.parent.name
        if unit in ("common", "top", "lint") or listing.stem != unit:
            continue
        if unit not in TESTS:
            sys.exit(f"error: no test named for unit {unit}")
        for name in listing.read_text().split():
            if name not in GENERATED:
                yield unit, name


def words(text):
    return set(re.split(r"\W+|_", text.lower()))


def code_of(text):
    return text.split("//")[0].rstrip()


def masked(text):
    """The text with range selects and cast widths blanked, so their operators never mutate."""
    return re.sub(r"\[[^\[\]]*:[^\[\]]*\]|\([^()]*\)(?=')", lambda match: " " * len(match.group()), text)


def sites(text, start):
    """Every (operator, begin, end, replacement) in the expression part of a line."""
    found = []
    view = masked(text)
    for name, pattern, replacement in OPERATORS:
        for match in re.compile(pattern).finditer(view, start):
            found.append((name, match.start(), match.end(), match.expand(replacement)))

    # a condition that closes on its own line can be negated whole
    condition = re.search(r"\bif\s*\(", text)
    if condition:
        depth = 0
        for position in range(condition.end() - 1, len(text)):
            depth += {"(": 1, ")": -1}.get(text[position], 0)
            if depth == 0:
                inner = text[condition.end():position]
                found.append(("negate-if", condition.end(), position, f"!({inner})"))
                break
    return found


def mutate(text, site):
    _, begin, end, replacement = site
    return text[:begin] + replacement + text[end:]


def candidates(unit, name):
    lines = (ROOT / name).read_text().splitlines()
    stripped = [line.strip() for line in lines]
    counters = set(re.findall(r"(\w+?)(?:_r|_nxt)?(?:\[\w+\])?\s*<?=\s*\1(?:_r|_nxt)?(?:\[\w+\])?\s*[-+]",
                              "\n".join(stripped)))
    header = False
    typedef = False
    assertions = False
    depth = 0
    previous = ";"
    head = ""
    for number, line in enumerate(lines, 1):
        code = code_of(line)
        text = code.strip()
        if not text:
            continue
        opened = depth
        depth += text.count("(") + text.count("{") - text.count(")") - text.count("}")
        continuation = opened > 0 or previous.endswith(CONTINUES)
        previous = text
        if not continuation:
            head = text

        # skipped regions
        if text.startswith("`ifndef SYNTHESIS"):
            assertions = True
        if assertions:
            assertions = not text.startswith("`endif")
            continue
        if re.match(r"module\b", text):
            header = True
        if header:
            header = not re.search(r"\)\s*;$", text)
            continue
        if text.startswith("typedef"):
            typedef = True
        if typedef:
            typedef = not text.endswith(";")
            continue
        if DECLARATION.match(head) or head.startswith(("for", "always", "assert")) or text.startswith("."):
            continue
        if re.match(r"\w+\s+(#\s*\(|\w+\s*\()", head) or re.search(r"begin\s*:\s*g_", text):
            continue
        if re.match(r"if\s*\(\s*!\s*i_rst_n\s*\)", text) or re.match(r"(assign\s+)?unused", head):
            continue
        if stripped.count(line.strip()) != 1:
            continue

        # expression part: the right-hand side of an assignment, or the whole line
        start = 0
        if not continuation and not CONDITION.match(code):
            label = CASE_LABEL.match(code)
            offset = label.end() if label else 0
            assignment = ASSIGNMENT.match(code[offset:])
            if assignment:
                start = offset + assignment.end()
        found = sites(code, start)
        if not found:
            continue

        # kind: conditions, handshakes, state, counters and enables are control
        target = ASSIGNMENT.match(CASE_LABEL.sub("", head, count=1))
        control = CONDITION.match(head) or "?" in code or HANDSHAKE_WORDS & words(code[start:])
        assigned = re.sub(SELECT, "", target.group(3)) if target else ""
        if assigned and (CONTROL_STEMS.search(assigned.lower()) or CONTROL_WORDS & words(assigned)
                         or re.sub(r"_r$|_nxt$", "", assigned) in counters):
            control = True
        kind = "control" if control else "datapath"
        yield {"unit": unit, "file": name, "line": number, "kind": kind, "old": line.strip(),
               "new": [(mutate(code, site) + line[len(code):]).strip() for site in found],
               "operators": [site[0] for site in found]}


# seeded shuffles
def shuf(items, count, key):
    """The first count of items in the order of shuf, seeded from SEED and key."""
    stream = hashlib.shake_256(f"{SEED}/{key}".encode()).digest(1 << 16)
    with tempfile.NamedTemporaryFile() as source:
        source.write(stream)
        source.flush()
        result = subprocess.run(["shuf", "-n", str(count), f"--random-source={source.name}"],
                                input="".join(f"{item}\n" for item in items), text=True,
                                capture_output=True, check=True)
    return result.stdout.splitlines()


def shares(weights, total, floor):
    """Largest-remainder split of total in proportion to weights, with floor rows each."""
    room = {key: weight - floor for key, weight in weights.items()}
    spare = total - floor * len(weights)
    ideal = {key: spare * room[key] / sum(room.values()) for key in weights}
    quota = {key: floor + int(ideal[key]) for key in weights}
    for key in sorted(weights, key=lambda key: int(ideal[key]) - ideal[key])[:total - sum(quota.values())]:
        quota[key] += 1
    return quota


def split(per_unit, pool, half):
    """Control rows per unit, near its own control share, so that they total half."""
    sizes = {unit: (len(pool.get((unit, "control"), [])), len(pool.get((unit, "datapath"), [])))
             for unit in per_unit}
    ideal = {unit: per_unit[unit] * control / (control + datapath)
             for unit, (control, datapath) in sizes.items()}
    low = {unit: max(0, per_unit[unit] - sizes[unit][1]) for unit in per_unit}
    high = {unit: min(per_unit[unit], sizes[unit][0]) for unit in per_unit}
    chosen = {unit: min(max(int(ideal[unit]), low[unit]), high[unit]) for unit in per_unit}
    while sum(chosen.values()) < half:
        unit = max((unit for unit in per_unit if chosen[unit] < high[unit]),
                   key=lambda unit: ideal[unit] - chosen[unit])
        chosen[unit] += 1
    while sum(chosen.values()) > half:
        unit = min((unit for unit in per_unit if chosen[unit] > low[unit]),
                   key=lambda unit: ideal[unit] - chosen[unit])
        chosen[unit] -= 1
    return chosen


def draw(arguments):
    rows = read_table() if TABLE.exists() else []
    if rows and not arguments.add:
        sys.exit(f"error: {TABLE.relative_to(ROOT)} exists, and later draws only add rows (--add)")
    count = arguments.add or 30
    unknown = set(arguments.units or []) - set(TESTS)
    if unknown:
        sys.exit(f"error: no unit {' '.join(sorted(unknown))}")
    tag = (f"add{len(rows)}" if rows else "first") + (f"/since/{arguments.since}" if arguments.since else "") \
        + (f"/units/{'/'.join(sorted(arguments.units))}" if arguments.units else "")
    taken = {(row["file"], row["old"]) for row in rows}

    added = added_lines(arguments.since) if arguments.since else None
    pool = {}
    for unit, name in unit_files():
        if arguments.units and unit not in arguments.units:
            continue
        for candidate in candidates(unit, name):
            if added is not None and candidate["line"] not in added.get(name, set()):
                continue
            if (candidate["file"], candidate["old"]) not in taken:
                pool.setdefault((unit, candidate["kind"]), []).append(candidate)
    units = sorted({unit for unit, _ in pool})
    for unit in units:
        print(f"{unit:6} {len(pool.get((unit, 'control'), [])):4} control "
              f"{len(pool.get((unit, 'datapath'), [])):4} datapath candidates")

    # per unit in proportion to its candidates, then half of them control
    sizes = {unit: len(pool.get((unit, "control"), [])) + len(pool.get((unit, "datapath"), []))
             for unit in units}
    per_unit = shares(sizes, count, 1 if count >= len(units) else 0)
    control = split(per_unit, pool, count // 2)

    drawn = []
    for unit in units:
        for kind, number in (("control", control[unit]), ("datapath", per_unit[unit] - control[unit])):
            entries = {f"{c['file']}:{c['line']}": c for c in pool.get((unit, kind), [])}
            for key in shuf(sorted(entries), number, f"{tag}/{unit}/{kind}"):
                drawn.append(entries[key])

    for candidate in drawn:
        key = f"{candidate['file']}:{candidate['line']}"
        labels = [f"{index}" for index in range(len(candidate["new"]))]
        pick = int(shuf(labels, 1, f"{tag}/{key}/operator")[0])
        rows.append({
            "id": f"m{max((int(row['id'][1:]) for row in rows), default=0) + 1:02}",
            "unit": candidate["unit"],
            "file": candidate["file"],
            "line": candidate["line"],
            "kind": candidate["kind"],
            "operator": candidate["operators"][pick],
            "old": candidate["old"],
            "new": candidate["new"][pick],
            "test": TESTS[candidate["unit"]],
            "status": "",
        })
    write_table(rows)
    print(f"{len(drawn)} rows drawn into {TABLE.relative_to(ROOT)}")


def added_lines(revision):
    """Line numbers of rtl/ that the working tree adds or changes since revision, per file."""
    diff = subprocess.run(["git", "diff", "--unified=0", revision, "--", "rtl"], cwd=ROOT,
                          capture_output=True, text=True, check=True).stdout
    added = {}
    name = None
    for line in diff.splitlines():
        if line.startswith("+++ "):
            name = line[6:] if line.startswith("+++ b/") else None
        elif line.startswith("@@") and name:
            start, _, count = re.match(r"@@ -\S+ \+(\d+)(,(\d+))?", line).groups()
            first = int(start)
            added.setdefault(name, set()).update(range(first, first + int(count if count is not None else 1)))
    return added


# table
def read_table():
    with TABLE.open(newline="") as table:
        return list(csv.DictReader(line for line in table if not line.startswith("#")))


def write_table(rows):
    TABLE.parent.mkdir(parents=True, exist_ok=True)
    with TABLE.open("w", newline="") as table:
        table.write(NOTICE + "\n")
        writer = csv.DictWriter(table, COLUMNS, lineterminator="\n")
        writer.writeheader()
        writer.writerows(rows)


# runs
BUILD_ERROR = re.compile(r"%Error: (Exiting due to|Cannot continue|Internal Error)|make(\[\d+\])?: \*\*\*|"
                         r"failed earlier in this session")


def copy_tree(folder):
    shutil.rmtree(folder, ignore_errors=True)
    folder.mkdir(parents=True)
    subprocess.run(["rsync", "-a", "--exclude=/build", "--exclude=/.venv", "--exclude=/.git",
                    "--exclude=__pycache__", f"{ROOT}/", f"{folder}/"], check=True)


def pytest(folder, tests, timeout, log_name="pytest.log"):
    """Run pytest node ids in a copy: passed, failed, no build, error or timeout."""
    log = folder / log_name
    with log.open("w") as output:
        process = subprocess.Popen([sys.executable, "-m", "pytest", "-q", *tests], cwd=folder,
                                   stdout=output, stderr=subprocess.STDOUT, start_new_session=True)
        try:
            code = process.wait(timeout)
        except subprocess.TimeoutExpired:
            os.killpg(process.pid, signal.SIGKILL)
            process.wait()
            code = None

    # A failed build is never a kill, so the log is checked for one first.
    if code is None:
        return "timeout"
    if code == 0:
        return "passed"
    if BUILD_ERROR.search(log.read_text(errors="replace")):
        return "no build"
    return "failed" if code == 1 else f"error {code}"


def settled(row):
    return row["status"].startswith(SETTLED)


def mutated_copy(row):
    """A copy of the repository with the row applied, or None if its line is not found once."""
    folder = WORK / row["id"]
    copy_tree(folder)
    source = folder / row["file"]
    lines = source.read_text().split("\n")
    found = [index for index, line in enumerate(lines) if line.strip() == row["old"]]
    if len(found) != 1:
        return None
    line = lines[found[0]]
    lines[found[0]] = line[:len(line) - len(line.lstrip())] + row["new"]
    source.write_text("\n".join(lines))
    return folder


def baseline(nodes, timeout):
    """Run the nodes of one test file one after another on the clean copy. Nodes of one file
    share its test folder and the result file of each item, so they never run side by side."""
    results = {}
    for node in nodes:
        log_name = "pytest_" + re.sub(r"\W+", "_", node) + ".log"
        results[node] = pytest(WORK / "clean", [node], timeout, log_name)
        print(f"clean  {node}: {results[node]}", flush=True)
    return results


def mutant(row, timeout, clean):
    begin = time.monotonic()
    if settled(row):
        status = row["status"].split(":")[0]
    elif any(clean[node] != "passed" for node in row["test"].split()):
        status = "untested"
    else:
        folder = mutated_copy(row)
        if folder is None:
            status = "line gone"
        else:
            result = pytest(folder, row["test"].split(), timeout)
            shutil.rmtree(folder / "build", ignore_errors=True)
            status = {"passed": "survived", "failed": "killed"}.get(result, result)
    seconds = f"{time.monotonic() - begin:5.0f} s" if not settled(row) else ""
    print(f"{row['id']:6} {row['unit']:6} {row['kind']:8} {row['operator']:16} {status:10} {seconds}", flush=True)
    return status


def prepare():
    # copies build without coverage and share one compiler cache
    os.environ["MBST_COVERAGE"] = "0"
    os.environ.setdefault("CCACHE_DIR", str(ROOT / "build/ccache"))


def selected(arguments):
    prepare()
    table = read_table()
    rows = [row for row in table if (not arguments.units or row["unit"] in arguments.units)
            and (not arguments.rows or row["id"] in arguments.rows)]
    missing = set(arguments.units or []) - {row["unit"] for row in rows}
    missing |= set(arguments.rows or []) - {row["id"] for row in rows}
    if missing:
        sys.exit(f"error: no rows for {' '.join(sorted(missing))}")
    return table, rows


def run(arguments):
    table, rows = selected(arguments)
    if sum(row["status"].startswith("waived") for row in table) > 2:
        sys.exit("error: more than two rows are waived")
    jobs = arguments.jobs or max(1, len(os.sched_getaffinity(0)) // 2)

    # Each test item must pass on the clean copy, or a failure would count as a kill.
    nodes = sorted({node for row in rows if not settled(row) for node in row["test"].split()})
    if nodes:
        copy_tree(WORK / "clean")
    with ThreadPoolExecutor(jobs) as pool:
        by_file = {}
        for node in nodes:
            by_file.setdefault(node.split("::")[0], []).append(node)
        clean = {}
        for results in pool.map(lambda group: baseline(group, arguments.timeout), by_file.values()):
            clean.update(results)
        shutil.rmtree(WORK / "clean" / "build", ignore_errors=True)
        statuses = list(pool.map(lambda row: mutant(row, arguments.timeout, clean), rows))

    counts = {status: statuses.count(status) for status in statuses}
    summary = f"{counts.pop('killed', 0)} killed, {counts.pop('survived', 0)} survived, " \
              f"{counts.pop('no build', 0)} no build"
    print(", ".join([summary] + [f"{number} {status}" for status, number in sorted(counts.items())]))

    if arguments.record:
        for row, status in zip(rows, statuses):
            if not settled(row):
                row["status"] = status
        write_table(table)

    # Anything but a kill, an equivalence proof, a waiver or a gone line needs attention.
    sys.exit(any(status not in SETTLED + ("killed",) for status in statuses))


def items(arguments):
    """Run each row against every item of its unit's test files, one item at a time."""
    _, rows = selected(arguments)
    for row in rows:
        if settled(row):
            continue
        files = sorted({node.split("::")[0] for node in TESTS[row["unit"]].split()})
        nodes = arguments.items
        if not nodes:
            listing = subprocess.run([sys.executable, "-m", "pytest", "-q", "--collect-only", *files], cwd=ROOT,
                                     capture_output=True, text=True, check=True).stdout
            # pytest names items from its rootdir, dv/, and the copies run from the repository root
            nodes = [name + "::" + line.split("::", 1)[1] for line in listing.splitlines() if "::" in line
                     for name in files if name.endswith("/" + line.split("::")[0])]
        folder = mutated_copy(row)
        if folder is None:
            print(f"{row['id']:6} line gone", flush=True)
            continue
        for node in nodes:
            begin = time.monotonic()
            result = pytest(folder, [node], arguments.timeout, "pytest_" + re.sub(r"\W+", "_", node) + ".log")
            status = {"passed": "survived", "failed": "killed"}.get(result, result)
            print(f"{row['id']:6} {status:10} {time.monotonic() - begin:6.0f} s  {node}", flush=True)
            if status == "killed" and arguments.first:
                break
        shutil.rmtree(folder / "build", ignore_errors=True)


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    commands = parser.add_subparsers(dest="command", required=True)
    draw_command = commands.add_parser("draw", help="draw the lines and their faults into the table")
    draw_command.add_argument("--add", type=int, default=0, help="rows to add to an existing table")
    draw_command.add_argument("--since", help="draw only from lines added or changed since this revision")
    draw_command.add_argument("--units", nargs="+", help="draw only from the lines of these units")
    run_command = commands.add_parser("run", help="apply each row to a copy and run its test")
    run_command.add_argument("--units", nargs="+", help="units whose rows run (default all)")
    run_command.add_argument("--jobs", type=int, default=0, help="rows in parallel (default half the cores)")
    run_command.add_argument("--timeout", type=float, default=900, help="wall-clock seconds per test run")
    run_command.add_argument("--rows", nargs="+", help="row ids that run (default all)")
    run_command.add_argument("--record", action="store_true", help="write each status into the table")
    items_command = commands.add_parser("items", help="run rows against each item of their unit's tests")
    items_command.add_argument("--units", nargs="+", help="units whose rows run")
    items_command.add_argument("--rows", nargs="+", help="row ids that run")
    items_command.add_argument("--timeout", type=float, default=900, help="wall-clock seconds per item")
    items_command.add_argument("--first", action="store_true", help="stop a row at its first killing item")
    items_command.add_argument("--items", nargs="+",
                               help="items to try, in this order (default every item of the unit's tests)")
    arguments = parser.parse_args()
    {"draw": draw, "run": run, "items": items}[arguments.command](arguments)


if __name__ == "__main__":
    main()
