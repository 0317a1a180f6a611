#!/usr/bin/env python3
import os
import re
import shutil
import signal
import subprocess
import sys
import time
from concurrent.futures import ThreadPoolExecutor
from pathlib import Path

ROOT = Path(__file__).resolve().parent.parent
TABLE = ROOT / "dv" / "mutants.tsv"
PLANTED = ROOT / "dv" / "planted_faults.tsv"
WAIVED = ROOT / "dv" / "mutants_waived.txt"
PROOFS = ROOT / "dv" / "eqy"
KNOWN = ROOT / "dv" / "known_failing.txt"
WORK = Path(os.environ.get("MUTANT_DIR", ROOT / "build" / "mutants")).resolve()
COLUMNS = ["id", "file", "line", "old", "new", "unit", "test"]
HEADER = (
    "# Deliberate test bugs: each row is a one-line fault that scripts/mutants.py plants in a copy\n"
    "# of the RTL to show that its test catches it. The RTL itself never contains them.\n"
    "# Rows are only appended. A row is removed only when it does not build or its line is gone.\n"
)
MAX_WAIVED = 2
NEAR = 60
JOBS = max(1, int(os.environ.get("JOBS") or os.cpu_count() or 2))
TEST_LIMIT = int(os.environ.get("TEST_TIMEOUT", "600"))
BUILD_LIMIT = int(os.environ.get("BUILD_TIMEOUT", "3600"))
PROOF_LIMIT = int(os.environ.get("PROOF_TIMEOUT", "900"))
SEED = os.environ.get("SEED", "1")
SELECT = "al1_mutant_pkg::active"
PLANTED_BASE = 1000
PARALLEL_BUILDS = max(1, int(os.environ.get("MUTANT_BUILDS", "2")))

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
    "al1_atomic": "atomic",
    "al1_cmb_ctrl": "atomic",
    "al1_cmb_accum": "atomic",
    "al1_amo_alu": "atomic",
    "al1_link": "link",
    "al1_outq": "link",
    "al1_rsp_buf": "link",
    "al1_regs": "link",
    "al1_fifo": "fifo",
}
TESTS = {"fifo": "unit/tb_al1_fifo", "atomic": "unit/tb_al1_atomic"}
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
OPEN = "([{"
CLOSE = ")]}"

MUTANT_PACKAGE = f"""package al1_mutant_pkg;

  function automatic int unsigned selected();
    int unsigned id;
    if ($value$plusargs("mutant=M%d", id)) return id;
    if ($value$plusargs("mutant=P%d", id)) return {PLANTED_BASE} + id;
    return 0;
  endfunction

  int unsigned active = selected();

endpackage
"""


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


def read_table(table=TABLE):
    if not table.exists():
        return []
    rows = []
    for text in table.read_text().splitlines():
        if text.startswith("#") or not text.strip():
            continue
        fields = text.split("\t")
        if len(fields) != len(COLUMNS):
            fail(f"{table}: row with {len(fields)} fields: {text}")
        if fields[0] != "id":
            rows.append(dict(zip(COLUMNS, fields)))
    return rows


def locate_all(rows):
    """Find each row's old text at or near its recorded line; None where it is gone."""
    found = {}
    taken = {}
    for row in sorted(rows, key=lambda row: int(row["line"])):
        path = ROOT / row["file"]
        found[row["id"]] = None
        if not path.exists():
            continue
        lines = path.read_text().splitlines()
        used = taken.setdefault(row["file"], set())
        recorded = int(row["line"]) - 1
        hits = [index for index, text in enumerate(lines)
                if text.strip() == row["old"] and abs(index - recorded) <= NEAR
                and index not in used]
        if hits:
            index = min(hits, key=lambda index: abs(index - recorded))
            used.add(index)
            found[row["id"]] = index
    return found


def is_control(row, index):
    path = ROOT / row["file"]
    return any(number == index + 1 and control
               for number, _, control in candidate_lines(path))


def draw(count):
    rows = read_table()
    located = locate_all(rows)
    gone = [row["id"] for row in rows if located[row["id"]] is None]
    if gone:
        fail(f"rows {', '.join(gone)} no longer match the RTL; remove them before drawing")
    control_rows = sum(is_control(row, located[row["id"]]) for row in rows)
    taken = {(row["file"], row["old"]) for row in rows + read_table(PLANTED)}
    pools = {True: [], False: []}
    for path in unit_files():
        relative = str(path.relative_to(ROOT))
        for number, text, control in candidate_lines(path):
            if (relative, text.strip()) not in taken:
                pools[control].append((relative, number, text))

    # keep half of the whole table in control logic
    control_count = min(count, max(0, (len(rows) + count + 1) // 2 - control_rows))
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


def check(renumber):
    return all([check_table(table, renumber) for table in (TABLE, PLANTED)])


def check_table(table, renumber):
    rows = read_table(table)
    located = locate_all(rows)
    good = True
    for row in rows:
        index = located[row["id"]]
        if index is None:
            print(f"{row['id']}  {row['file']}:{row['line']}  gone")
            good = False
        elif index + 1 != int(row["line"]):
            print(f"{row['id']}  {row['file']}:{row['line']}  found at line {index + 1}")
    if renumber:
        lines = table.read_text().splitlines(keepends=True)
        for position, text in enumerate(lines):
            fields = text.rstrip("\n").split("\t")
            if len(fields) == len(COLUMNS) and located.get(fields[0]) is not None:
                fields[2] = str(located[fields[0]] + 1)
                lines[position] = "\t".join(fields) + "\n"
        table.write_text("".join(lines))
    return good


def groups(code):
    stack = []
    pairs = []
    for index, char in enumerate(code):
        if char in OPEN:
            stack.append((char, index))
        elif char in CLOSE:
            if not stack or OPEN.index(stack[-1][0]) != CLOSE.index(char):
                return None
            pairs.append((stack.pop()[1], index))
    return pairs if not stack else None


def top_level(code, symbols):
    depth = 0
    for char in code:
        depth += (char in OPEN) - (char in CLOSE)
        if depth == 0 and char in symbols:
            return True
    return False


def split_assignment(code):
    depth = 0
    for index, char in enumerate(code):
        depth += (char in OPEN) - (char in CLOSE)
        if depth or char != "=":
            continue
        before = code[index - 1] if index else ""
        after = code[index + 1] if index + 1 < len(code) else ""
        if after == "=" or before in "=!>":
            continue
        if not code.endswith(";"):
            return None
        return code[: index + 1], code[index + 1: -1].strip()
    return None


def runtime_text(old, new, number):
    """The old line rewritten so that +mutant=M<number> selects the new text at run time."""
    select = f"{SELECT} == {number}"

    # same target, different right-hand side
    old_parts = split_assignment(old)
    new_parts = split_assignment(new)
    if old_parts and new_parts and old_parts[0] == new_parts[0]:
        return f"{old_parts[0]} ({select}) ? ({new_parts[1]}) : ({old_parts[1]});"

    # innermost bracketed expression that holds the whole change
    prefix = 0
    while prefix < min(len(old), len(new)) and old[prefix] == new[prefix]:
        prefix += 1
    suffix = 0
    while (suffix < min(len(old), len(new)) - prefix
           and old[len(old) - 1 - suffix] == new[len(new) - 1 - suffix]):
        suffix += 1
    shift = len(new) - len(old)
    old_groups = groups(old) or []
    for start, end in sorted(old_groups, key=lambda pair: pair[1] - pair[0]):
        if old[start] != "(" or start >= prefix or end < len(old) - suffix:
            continue
        old_inner = old[start + 1: end]
        new_inner = new[start + 1: end + shift]
        if new[end + shift: end + shift + 1] != ")" or groups(new_inner) is None:
            continue
        if top_level(old_inner, ",;") or top_level(new_inner, ",;"):
            continue
        return f"{old[: start + 1]}({select}) ? ({new_inner}) : ({old_inner}){old[end:]}"

    # a whole procedural statement
    plain = re.compile(r"\b(begin|end|assign|case|endcase|logic)\b")
    if old.endswith(";") and new.endswith(";") and not plain.search(old + new):
        return f"if ({select}) begin {new} end else begin {old} end"
    return None


def copy_tree(target):
    skipped = {"build", ".git"}
    if WORK.is_relative_to(ROOT):
        skipped.add(WORK.relative_to(ROOT).parts[0])
    shutil.rmtree(target, ignore_errors=True)
    shutil.copytree(ROOT, target,
                    ignore=lambda folder, names: [name for name in names
                                                  if Path(folder) == ROOT and name in skipped])


def edit_lines(tree, edits):
    for relative, changes in edits.items():
        path = tree / relative
        lines = path.read_text().splitlines(keepends=True)
        for index, text in changes.items():
            indent = lines[index][: len(lines[index]) - len(lines[index].lstrip())]
            lines[index] = indent + text + "\n"
        path.write_text("".join(lines))


def add_package(tree):
    (tree / "rtl" / "al1_mutant_pkg.sv").write_text(MUTANT_PACKAGE)
    for relative in ("rtl/al1_large.f", "rtl/al1_small.f", "dv/unit/unit.f"):
        path = tree / relative
        path.write_text("rtl/al1_mutant_pkg.sv\n" + path.read_text())


def parse_test(test):
    kind, _, name = test.partition("/")
    if kind in ("large", "small") and name:
        return kind, name
    if kind == "unit" and name:
        return name, None
    return None, None


def build(tree, kind, directory, jobs):
    flags = os.environ.get("SIM_FLAGS", "").split()
    if not flags:
        fail("SIM_FLAGS is not set; run this script through make mutants")
    if kind in ("large", "small"):
        top, files = "tb_top", ["-f", f"dv/sim_{kind}.f"]
    else:
        top, files = kind, ["-f", "dv/unit/unit.f"]
    directory.mkdir(parents=True, exist_ok=True)
    environment = dict(os.environ)
    if shutil.which("ccache"):
        environment["OBJCACHE"] = "ccache"
        environment["CCACHE_DIR"] = str(WORK / "ccache")
    command = (["verilator"] + flags + ["-j", str(jobs), "--top-module", top,
                                       "-Mdir", str(directory), "-o", f"V{top}"] + files)
    with (directory / "build.log").open("w") as log:
        try:
            status = subprocess.run(command, cwd=tree, stdout=log, stderr=subprocess.STDOUT,
                                    env=environment, timeout=BUILD_LIMIT).returncode
        except subprocess.TimeoutExpired:
            status = -1
    binary = directory / f"V{top}"
    return binary if status == 0 and binary.exists() else None


def error_lines(log):
    found = set()
    for match in re.finditer(r"%Error[\w-]*: (rtl/[\w/.]+):(\d+):", log.read_text(errors="replace")):
        found.add((match[1], int(match[2]) - 1))
    return found


def simulate(binary, test, plusargs, log):
    command = [str(binary), f"+verilator+seed+{SEED}", "+verilator+rand+reset+2",
               f"+seed={SEED}"] + ([f"+test={test}"] if test else []) + plusargs
    with log.open("w") as output:
        process = subprocess.Popen(command, cwd=binary.parent, stdout=output,
                                   stderr=subprocess.STDOUT, start_new_session=True)
        try:
            status = process.wait(timeout=TEST_LIMIT)
        except subprocess.TimeoutExpired:
            os.killpg(process.pid, signal.SIGKILL)
            process.wait()
            return "timeout"
    text = log.read_text(errors="replace")
    if status != 0 or re.search(r"%Error|%Fatal|TEST FAILED", text):
        return "failed"
    if not re.search(r"^TEST PASSED", text, re.M):
        return "failed"
    return "passed"


def listed(path):
    entries = {}
    if path.exists():
        for text in path.read_text().splitlines():
            fields = text.split(None, 1)
            if fields and re.fullmatch(r"M\d+", fields[0]):
                entries[fields[0]] = fields[1] if len(fields) > 1 else ""
    return entries


def proof_of(mutant):
    """The row's proof in dv/eqy: an eqy script, or an sby miter where inputs must be assumed."""
    found = [PROOFS / f"{mutant}.{kind}" for kind in ("eqy", "sby")]
    found = [path for path in found if path.exists()]
    if len(found) > 1:
        fail(f"{mutant} has both an eqy and an sby proof in {PROOFS}")
    return found[0] if found else None


def prove(row, index):
    """Run the row's proof, with the original RTL in gold/ and the mutated RTL in gate/."""
    script = proof_of(row["id"])
    place = WORK / "eqy" / row["id"]
    shutil.rmtree(place, ignore_errors=True)
    place.mkdir(parents=True)
    for side in ("gold", "gate"):
        shutil.copytree(ROOT / "rtl", place / side / "rtl")
    edit_lines(place / "gate", {row["file"]: {index: row["new"]}})
    if script.suffix == ".sby":
        # a miter reads both units into one design, so the mutated one is renamed
        mutated = place / "gate" / row["file"]
        stem = Path(row["file"]).stem
        text, renamed = re.subn(rf"^module {stem}\b", f"module {stem}_mutant", mutated.read_text(),
                                flags=re.M)
        if renamed != 1:
            return "proof failed"
        mutated.write_text(text)
        for folder in ("eqy", "formal"):
            shutil.copytree(ROOT / "dv" / folder, place / "dv" / folder)
        command = ["sby", "-f", "-d", "run", str(script)]
    else:
        command = ["eqy", "-f", "-j", str(max(1, JOBS // 4)), "-d", "run", str(script)]
    try:
        status = subprocess.run(command, cwd=place, stdout=(place / "proof.log").open("w"),
                                stderr=subprocess.STDOUT, timeout=PROOF_LIMIT).returncode
    except subprocess.TimeoutExpired:
        return "proof timed out"
    if status == 0 and (place / "run" / "PASS").exists():
        return "proved equivalent"
    return "proof failed"


def run(ids):
    started = time.monotonic()
    rows = read_table() + read_table(PLANTED)
    if not rows:
        fail(f"{TABLE} holds no mutants")
    if ids:
        missing = set(ids) - {row["id"] for row in rows}
        if missing:
            fail(f"no rows {', '.join(sorted(missing))}")
        rows = [row for row in rows if row["id"] in ids]
    located = locate_all(rows)
    known = KNOWN.read_text() if KNOWN.exists() else ""
    shutil.rmtree(WORK / "runs", ignore_errors=True)
    (WORK / "runs").mkdir(parents=True)

    # rows that cannot run
    outcome = {}
    kinds = {}
    for row in rows:
        kind, test = parse_test(row["test"])
        if located[row["id"]] is None:
            outcome[row["id"]] = "line gone"
        elif kind is None:
            outcome[row["id"]] = "bad test name"
        elif re.search(rf"^\s*{re.escape(row['test'])}(\s|$)", known, re.M):
            outcome[row["id"]] = "test already fails"
        else:
            kinds.setdefault(kind, []).append(row)

    # one copy per testbench with every fault selected at run time
    fallback = []
    runtime = {}
    for kind, members in kinds.items():
        runtime[kind] = []
        for row in members:
            number = int(row["id"][1:]) + (PLANTED_BASE if row["id"].startswith("P") else 0)
            text = runtime_text(code_of(row["old"]), code_of(row["new"]), number)
            if text is None:
                fallback.append(row)
            else:
                runtime[kind].append((row, text))

    def build_runtime(kind):
        tree = WORK / "src" / kind
        for attempt in range(3):
            copy_tree(tree)
            add_package(tree)
            edits = {}
            for row, text in runtime[kind]:
                edits.setdefault(row["file"], {})[located[row["id"]]] = text
            edit_lines(tree, edits)
            directory = WORK / "obj" / kind
            binary = build(tree, kind, directory, build_jobs)
            if binary:
                return binary
            broken = error_lines(directory / "build.log")
            moved = [(row, text) for row, text in runtime[kind]
                     if (row["file"], located[row["id"]]) in broken]
            # a compiler killed for memory is built once more, mostly from ccache
            if not moved and attempt == 0 and "Killed signal" in (directory / "build.log").read_text():
                continue
            if not moved:
                return None
            for item in moved:
                runtime[kind].remove(item)
                fallback.append(item[0])
        return None

    # proofs run beside the builds and count only for a row that survives
    provers = ThreadPoolExecutor(max_workers=2)
    proofs = {row["id"]: provers.submit(prove, row, located[row["id"]]) for row in rows
              if located[row["id"]] is not None and proof_of(row["id"]) is not None}

    build_jobs = max(1, JOBS // PARALLEL_BUILDS)
    print(f"building {len(kinds)} testbenches with every fault selectable at run time")
    with ThreadPoolExecutor(max_workers=PARALLEL_BUILDS) as pool:
        binaries = dict(zip(kinds, pool.map(build_runtime, list(kinds))))

    # rows that could not be rewritten get a copy of their own
    def build_fallback(row):
        tree = WORK / "src" / row["id"]
        copy_tree(tree)
        edit_lines(tree, {row["file"]: {located[row["id"]]: row["new"]}})
        kind, _ = parse_test(row["test"])
        return build(tree, kind, WORK / "obj" / row["id"], build_jobs)

    own = {}
    if fallback:
        print(f"building {len(fallback)} mutants with a copy of their own: "
              + ", ".join(row["id"] for row in fallback))
        with ThreadPoolExecutor(max_workers=PARALLEL_BUILDS) as pool:
            own = dict(zip((row["id"] for row in fallback), pool.map(build_fallback, fallback)))
    built = time.monotonic()

    # every test once without a fault, then every row with its fault
    jobs = []
    for kind, members in kinds.items():
        if binaries[kind] is None:
            for row in members:
                outcome.setdefault(row["id"], "build error")
            continue
        for test in sorted({row["test"] for row in members}):
            jobs.append((test, binaries[kind], parse_test(test)[1], []))
        for row, _ in runtime[kind]:
            jobs.append((row["id"], binaries[kind], parse_test(row["test"])[1],
                         [f"+mutant={row['id']}"]))
    for row in fallback:
        if own.get(row["id"]) is None:
            outcome[row["id"]] = "build error"
        else:
            jobs.append((row["id"], own[row["id"]], parse_test(row["test"])[1], []))

    def run_job(job):
        label, binary, test, plusargs = job
        return simulate(binary, test, plusargs, WORK / "runs" / f"{label.replace('/', '.')}.log")

    with ThreadPoolExecutor(max_workers=JOBS) as pool:
        results = dict(zip((job[0] for job in jobs), pool.map(run_job, jobs)))
    finished = time.monotonic()

    baseline_good = True
    for label, result in results.items():
        if not re.fullmatch(r"[MP]\d+", label):
            print(f"{'PASS' if result == 'passed' else 'FAIL'} {label} without a fault ({result})")
            baseline_good = baseline_good and result == "passed"
    for row in rows:
        result = results.get(row["id"])
        if result is not None:
            outcome[row["id"]] = {"failed": "killed", "passed": "survived"}.get(result, result)

    # survivors: an equivalence proof, or one of at most two waivers
    waived = listed(WAIVED)
    if len(waived) > MAX_WAIVED:
        fail(f"{WAIVED} waives {len(waived)} mutants, at most {MAX_WAIVED} are allowed")
    final = {}
    provers.shutdown(wait=True)
    for row in rows:
        result = outcome[row["id"]]
        if result == "survived" and row["id"] in proofs:
            result = proofs[row["id"]].result()
        elif result == "survived" and row["id"] in waived:
            result = "waived"
        final[row["id"]] = result

    tally = {}
    with (WORK / "results.tsv").open("w") as table:
        for row in rows:
            result = final[row["id"]]
            tally[result] = tally.get(result, 0) + 1
            line = "?" if located[row["id"]] is None else located[row["id"]] + 1
            table.write(f"{row['id']}\t{result}\t{row['test']}\n")
            note = f"  ({waived[row['id']]})" if result == "waived" else ""
            print(f"{row['id']}  {row['file']}:{line}  {row['test']}  {result}{note}")
    print(", ".join(f"{count} {result}" for result, count in sorted(tally.items())))
    print(f"builds {built - started:.0f} s, runs {finished - built:.0f} s, "
          f"total {time.monotonic() - started:.0f} s")
    accepted = {"killed", "waived", "proved equivalent"}
    return baseline_good and all(result in accepted for result in final.values())


def prove_all():
    rows = {row["id"]: row for row in read_table()}
    located = locate_all(list(rows.values()))
    scripts = sorted(PROOFS.glob("M*.eqy")) + sorted(PROOFS.glob("M*.sby"))
    if not scripts:
        fail(f"no proofs in {PROOFS}")
    good = True
    for script in scripts:
        row = rows.get(script.stem)
        if row is None or located[row["id"]] is None:
            result = "no such row in the table"
        else:
            result = prove(row, located[row["id"]])
        print(f"{script.stem}  {result}")
        good = good and result == "proved equivalent"
    return good


USAGE = """usage:
  mutants.py draw N        append N rows to dv/mutants.tsv, keeping half of the table in control logic
  mutants.py check         report rows whose old text has moved or is gone
  mutants.py renumber      write the current line of every row into its table
  mutants.py run [ID...]   run every row of both tables (or the given ones) against its test
  mutants.py prove         run the equivalence proof of every row in dv/eqy"""


def main():
    arguments = sys.argv[1:]
    if len(arguments) == 2 and arguments[0] == "draw" and arguments[1].isdigit():
        draw(int(arguments[1]))
    elif arguments == ["check"]:
        sys.exit(0 if check(False) else 1)
    elif arguments == ["renumber"]:
        sys.exit(0 if check(True) else 1)
    elif arguments == ["prove"]:
        sys.exit(0 if prove_all() else 1)
    elif arguments and arguments[0] == "run":
        sys.exit(0 if run(arguments[1:]) else 1)
    else:
        fail(USAGE)


if __name__ == "__main__":
    main()
