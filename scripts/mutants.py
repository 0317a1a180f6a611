#!/usr/bin/env python3
import os
import re
import shutil
import signal
import subprocess
import sys
import tempfile
from concurrent.futures import ThreadPoolExecutor
from pathlib import Path

ROOT = Path(__file__).resolve().parent.parent
TABLE = ROOT / "dv" / "mutants.tsv"
WORK = Path(os.environ.get("MUTANT_DIR", ROOT / "build" / "mutants")).resolve()
COLUMNS = ["id", "file", "line", "old", "new", "unit", "test"]
HEADER = (
    "# Deliberate one-line faults in the RTL, used to check that the tests catch them.\n"
    "# scripts/mutants.py applies each row to a copy of the repository, never to rtl/ itself.\n"
    "# Rows are only appended. A row is removed only when it does not build or its line is gone.\n"
)
TIME_LIMIT = int(os.environ.get("MUTANT_TIMEOUT", "3600"))
TEST_LIMIT = int(os.environ.get("TEST_TIMEOUT", "600"))
WAIVED = ROOT / "dv" / "mutants_waived.txt"
MAX_WAIVED = 2
PARALLEL = max(1, int(os.environ.get("MUTANT_JOBS", "4")))
BUILD_JOBS = max(1, (os.cpu_count() or 2) // PARALLEL)

UNITS = {
    "al1_tag_pipe": "tag_pipe",
    "al1_tag_array": "tag_pipe",
    "al1_plru": "tag_pipe",
    "al1_epoch_mgr": "epoch_mgr",
    "al1_mshr": "mshr",
    "al1_data_banks": "data_banks",
    "al1_ret_path": "data_banks",
    "al1_store_path": "store_path",
    "al1_wr_track": "store_path",
    "al1_link": "link",
    "al1_outq": "link",
    "al1_rsp_buf": "link",
    "al1_regs": "link",
    "al1_fifo": "fifo",
}
TESTS = {"fifo": "unit/tb_al1_fifo"}
DEFAULT_TEST = "large/random_mix"
EXCLUDED = {"al1_pkg.sv", "al1_top.sv"}

# fault operators: name, pattern, replacement
OPERATORS = [
    ("eq_to_ne", r"==", "!="),
    ("ne_to_eq", r"!=", "=="),
    ("lt_to_le", r"(?<![<\-=])<(?![<=])", "<="),
    ("gt_to_ge", r"(?<![>\-=])>(?![>=])", ">="),
    ("plus_to_minus", r"(\s)\+(\s*)(1'b1|1)\b", r"\1-\2\3"),
    ("minus_to_plus", r"(\s)-(\s*)(1'b1|1)\b", r"\1+\2\3"),
    ("and_to_or", r"&&", "||"),
    ("or_to_and", r"\|\|", "&&"),
    ("index_plus_one", r"(?<=\w\[)(\d+)(?=\])", lambda match: str(int(match[1]) + 1)),
    ("zero_to_one", r"1'b0", "1'b1"),
    ("one_to_zero", r"1'b1", "1'b0"),
    ("drop_term", r"\s*(&&|\|\|)\s*!?[\w.]+(\[[\w:+\-]+\])?(?=\s*[);])", ""),
]

CONTROL_NAMES = re.compile(
    r"(state|valid|ready|count|credit|timer|ptr|phase|busy|full|empty|pending|open|closed|"
    r"epoch|head|tail|rr|free|avail|done)\w*\s*(\[[^\]]*\])*\s*(<=|=)(?!=)"
)
SKIPPED = re.compile(r"^\s*(logic|localparam|parameter|input|output|typedef|import|module|`|for\b)")


def fail(message):
    print(f"error: {message}", file=sys.stderr)
    sys.exit(1)


def code_of(text):
    return text.split("//", 1)[0].rstrip()


def unit_files():
    files = []
    for path in sorted((ROOT / "rtl").glob("al1_*.sv")):
        if path.name not in EXCLUDED:
            if path.stem not in UNITS:
                fail(f"{path.name} has no unit in scripts/mutants.py")
            files.append(path)
    return files


def candidate_lines(path):
    """Yield (line number, text, is_control) for lines that an operator can change."""
    in_always = False
    assert_depth = 0
    for number, text in enumerate(path.read_text().splitlines(), 1):
        code = code_of(text)
        # an assertion macro may span lines; none of its lines is a design fault
        if assert_depth > 0 or "`AL1_ASSERT" in code:
            assert_depth += code.count("(") - code.count(")")
            assert_depth = max(assert_depth, 0)
            continue
        if re.search(r"\balways_(ff|comb)\b", code):
            in_always, opened, depth = True, False, 0
        if in_always:
            begins = len(re.findall(r"\bbegin\b", code))
            opened = opened or begins > 0
            depth += begins - len(re.findall(r"\bend\b", code))
        control = in_always and bool(
            re.match(r"\s*(end\s+)?(else\s+)?(if|case)\b", code) or CONTROL_NAMES.search(code)
        )
        if in_always and (depth <= 0 if opened else ";" in code):
            in_always = False
        skip = SKIPPED.match(code) or re.search(r"AL1_ASSERT|always|rst_ni|begin\s*:", code)
        if "\t" in text or skip:
            continue
        if mutations(code):
            yield number, text, control


def mutations(code):
    found = []
    for name, pattern, replacement in OPERATORS:
        for match in re.finditer(pattern, code):
            if isinstance(replacement, str):
                middle = match.expand(replacement)
            else:
                middle = replacement(match)
            found.append((name, code[: match.start()] + middle + code[match.end():]))
    negated = re.match(r"(\s*(?:end\s+)?(?:else\s+)?if\s*)\((.*)\)(\s*begin)?\s*$", code)
    if negated:
        found.append(("negate_condition",
                      f"{negated[1]}(!({negated[2]})){negated[3] or ''}"))
    return [item for item in found if item[1] != code]


def shuf(items, count):
    if not items or count <= 0:
        return []
    lines = "\n".join(str(index) for index in range(len(items))) + "\n"
    picked = subprocess.run(["shuf", "-n", str(count)], input=lines, text=True,
                            capture_output=True, check=True).stdout.split()
    return [items[int(index)] for index in picked]


def read_table():
    if not TABLE.exists():
        return []
    rows = []
    for text in TABLE.read_text().splitlines():
        if text.startswith("#") or not text.strip():
            continue
        fields = text.split("\t")
        if len(fields) != len(COLUMNS):
            fail(f"{TABLE}: row with {len(fields)} fields: {text}")
        if fields[0] != "id":
            rows.append(dict(zip(COLUMNS, fields)))
    return rows


def draw(count):
    rows = read_table()
    taken = {(row["file"], row["old"]) for row in rows}
    pools = {True: [], False: []}
    for path in unit_files():
        relative = str(path.relative_to(ROOT))
        for number, text, control in candidate_lines(path):
            if (relative, text.strip()) not in taken:
                pools[control].append((relative, number, text))
    control_count = (count + 1) // 2
    picked = shuf(pools[True], control_count) + shuf(pools[False], count - control_count)
    if len(picked) != count:
        fail(f"only {len(picked)} candidate lines for {count} mutants")

    next_id = 1 + max((int(row["id"][1:]) for row in rows), default=0)
    new_rows = []
    for relative, number, text in picked:
        code = code_of(text)
        _, new_code = shuf(mutations(code), 1)[0]
        unit = UNITS[Path(relative).stem]
        new_rows.append([f"M{next_id:03d}", relative, str(number), text.strip(),
                         (new_code + text[len(code):]).strip(), unit,
                         TESTS.get(unit, DEFAULT_TEST)])
        next_id += 1

    with TABLE.open("a") as table:
        if table.tell() == 0:
            table.write(HEADER + "\t".join(COLUMNS) + "\n")
        for row in new_rows:
            table.write("\t".join(row) + "\n")
            print("\t".join(row))


def apply_row(copy, row):
    path = copy / row["file"]
    if not path.exists():
        return "line gone"
    lines = path.read_text().splitlines(keepends=True)
    index = int(row["line"]) - 1
    if not (0 <= index < len(lines) and lines[index].strip() == row["old"]):
        matches = [i for i, text in enumerate(lines) if text.strip() == row["old"]]
        if len(matches) != 1:
            return "line gone"
        index = matches[0]
    indent = lines[index][: len(lines[index]) - len(lines[index].lstrip())]
    lines[index] = indent + row["new"] + "\n"
    path.write_text("".join(lines))
    return None


def run_row(row):
    test = row["test"]
    kind, _, name = test.partition("/")
    if kind not in ("unit", "large", "small") or not name:
        return "bad test name"
    known = ROOT / "dv" / "known_failing.txt"
    if known.exists() and re.search(rf"^\s*{re.escape(test)}(\s|$)", known.read_text(), re.M):
        return "test already fails"

    WORK.mkdir(parents=True, exist_ok=True)
    copy = Path(tempfile.mkdtemp(prefix=f"{row['id']}.", dir=WORK))
    try:
        skipped = {"build", ".git"}
        if WORK.is_relative_to(ROOT):
            skipped.add(WORK.relative_to(ROOT).parts[0])
        shutil.copytree(ROOT, copy, dirs_exist_ok=True,
                        ignore=lambda folder, names: [n for n in names if Path(folder) == ROOT
                                                      and n in skipped])
        problem = apply_row(copy, row)
        if problem:
            return problem
        # the other builds report an empty test list, which is ignored here
        if kind == "unit":
            selection = [f"UNIT_TESTS={name}", "TESTS_LARGE=", "TESTS_SMALL="]
        else:
            selection = ["UNIT_TESTS=", f"BUILDS={kind}", f"TESTS_{kind.upper()}={name}"]
        command = ["make", "--no-print-directory", "test", f"TEST_TIMEOUT={TEST_LIMIT}",
                   f"JOBS={BUILD_JOBS}"] + selection
        process = subprocess.Popen(command, cwd=copy, stdout=subprocess.PIPE,
                                   stderr=subprocess.STDOUT, text=True, start_new_session=True)
        try:
            output = process.communicate(timeout=TIME_LIMIT)[0]
        except subprocess.TimeoutExpired:
            os.killpg(process.pid, signal.SIGKILL)
            process.communicate()
            return "timeout"
        keep = WORK / row["id"]
        shutil.rmtree(keep, ignore_errors=True)
        for log in (copy / "build" / "test").rglob("*.log"):
            target = keep / log.relative_to(copy / "build" / "test")
            target.parent.mkdir(parents=True, exist_ok=True)
            shutil.copy(log, target)
        keep.mkdir(parents=True, exist_ok=True)
        (keep / "make.log").write_text(output)
        line = next((text for text in output.splitlines()
                     if re.match(rf"(PASS|FAIL) {re.escape(test)}( |$)", text)), None)
        if line is None:
            return "no result"
        if line.startswith("PASS"):
            return "survived"
        if "build failed" in line:
            return "build error"
        if "timed out" in line:
            return "timeout"
        return "killed"
    finally:
        shutil.rmtree(copy, ignore_errors=True)


def run(ids):
    rows = read_table()
    if not rows:
        fail(f"{TABLE} holds no mutants")
    selected = rows if ids is None else [row for row in rows if row["id"] in ids]
    missing = set(ids or []) - {row["id"] for row in selected}
    if missing:
        fail(f"no rows {', '.join(sorted(missing))}")
    WORK.mkdir(parents=True, exist_ok=True)
    outcomes = {}
    with ThreadPoolExecutor(max_workers=PARALLEL) as pool:
        results_list = list(pool.map(run_row, selected))
    with (WORK / "results.tsv").open("w") as results:
        for row, outcome in zip(selected, results_list):
            outcomes[row["id"]] = outcome
            results.write(f"{row['id']}\t{outcome}\t{row['test']}\n")
            print(f"{row['id']}  {row['file']}:{row['line']}  {row['test']}  {outcome}")
    tally = {}
    for outcome in outcomes.values():
        tally[outcome] = tally.get(outcome, 0) + 1
    print(", ".join(f"{number} {outcome}" for outcome, number in sorted(tally.items())))

    # a waived survivor is an equivalent mutant with its reason; a known one awaits a new test
    waived = listed(WAIVED)
    known = listed(ROOT / "dv" / "known_failing.txt", "mutant/")
    if len(waived) > MAX_WAIVED:
        fail(f"{WAIVED} waives {len(waived)} mutants, at most {MAX_WAIVED} are allowed")
    passed = True
    for mutant, outcome in outcomes.items():
        if outcome == "killed":
            continue
        if outcome == "survived" and mutant in waived:
            print(f"{mutant} survived, waived: {waived[mutant]}")
        elif outcome == "survived" and mutant in known:
            print(f"{mutant} survived, known issue: {known[mutant]}")
        else:
            passed = False
    return passed


def listed(path, prefix=""):
    entries = {}
    if path.exists():
        for text in path.read_text().splitlines():
            fields = text.split(None, 1)
            if fields and fields[0].startswith(prefix + "M"):
                entries[fields[0][len(prefix):]] = fields[1] if len(fields) > 1 else ""
    return entries


USAGE = """usage:
  mutants.py draw N       append N rows to dv/mutants.tsv, half of them in control logic
  mutants.py run ID...    apply each row to a copy of the repository and run its test
  mutants.py run-all      run every row, fails unless every row is killed"""


def main():
    if len(sys.argv) == 3 and sys.argv[1] == "draw" and sys.argv[2].isdigit():
        draw(int(sys.argv[2]))
    elif len(sys.argv) >= 3 and sys.argv[1] == "run":
        sys.exit(0 if run(sys.argv[2:]) else 1)
    elif len(sys.argv) == 2 and sys.argv[1] == "run-all":
        sys.exit(0 if run(None) else 1)
    else:
        fail(USAGE)


if __name__ == "__main__":
    main()
