#!/usr/bin/env python3
"""Draw RTL lines for mutation testing and pick one fault for each."""

import argparse
import hashlib
import re
import shutil
import subprocess
import sys
import tempfile
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]
TABLE = ROOT / "dv" / "mutants" / "mutants.tsv"
COLUMNS = ["id", "unit", "file", "line", "old", "new", "operator", "test", "class"]
NOTICE = ("# deliberate test bugs: run.py plants each row in a copy of the work tree, "
          "never in the design itself")

# unit, files and the unit test that covers them
UNITS = [
    ("ingest", ["lpw_ingest*.sv", "lpw_event_framer*.sv"], "ingest"),
    ("pair_array", ["lpw_pair*.sv"], "alpha"),
    ("recip_term", ["lpw_recip_term*.sv"], "alpha"),
    ("accum_log", ["lpw_acc*.sv", "lpw_merge*.sv", "lpw_log2*.sv"], "alpha"),
    ("stats", ["lpw_pu_stats*.sv", "lpw_stats*.sv", "lpw_hist*.sv", "lpw_recip10*.sv"], "stats"),
    ("weight", ["lpw_weight*.sv"], "weight"),
    ("egress", ["lpw_egress*.sv"], "egress"),
    ("control", ["lpw_control*.sv", "lpw_apb*.sv", "lpw_regfile*.sv", "lpw_counter*.sv",
                 "lpw_cdf*.sv"], "control"),
]

# the primary-vertex finder's units, each with a unit test or a top-level test of dv/pvf
PVF_UNITS = [
    ("ingest", ["lpw_pvf_ingest*.sv", "lpw_pvf_store*.sv", "lpw_event_framer*.sv"], "dv/pvf/pvf_mixed_random"),
    ("histogram", ["lpw_pvf_hist*.sv"], "dv/pvf/pvf_mixed_random"),
    ("peak", ["lpw_pvf_peak*.sv"], "pvf_peak_vertex"),
    ("vertex", ["lpw_pvf_vertex*.sv"], "pvf_peak_vertex"),
    ("associate", ["lpw_pvf_assoc*.sv"], "dv/pvf/pvf_dz_edge"),
    ("egress", ["lpw_pvf_egress*.sv"], "dv/pvf/pvf_snapshot"),
    ("control", ["lpw_pvf_control*.sv", "lpw_pvf_regfile*.sv", "lpw_pvf_counters*.sv"], "dv/pvf/pvf_regs"),
]

# the jet finder's units; the framer, counter and APB bridge stay with the released blocks' draws,
# and the shared modules that no released draw takes join the unit that uses them
JET_UNITS = [
    ("ingest", ["lpw_jet_ingest*.sv", "lpw_ingest_front.sv"], "dv/jet/jet_mixed_random"),
    ("sorter", ["lpw_jet_sorter*.sv", "lpw_sort_list.sv"], "jet_sorter"),
    ("cluster", ["lpw_jet_cluster*.sv"], "jet_cluster"),
    ("sums", ["lpw_jet_sums*.sv"], "jet_cluster"),
    ("axis", ["lpw_jet_axis*.sv"], "jet_axis"),
    ("rank", ["lpw_jet_rank*.sv", "lpw_rank_list.sv"], "dv/jet/jet_equal_pt"),
    ("egress", ["lpw_jet_egress*.sv", "lpw_slot_claim.sv"], "dv/jet/jet_snapshot"),
    ("control", ["lpw_jet_control*.sv", "lpw_jet_regfile*.sv", "lpw_jet_counters*.sv",
                 "lpw_staged_config.sv"], "dv/jet/jet_regs"),
]

# the tau and isolation engine's units; its lists and rank are wrappers of shared modules that
# the jet finder's draws take, so their lines are drawn with the units whose tests hold them
TAU_UNITS = [
    ("ingest", ["lpw_tau_ingest*.sv"], "tau_ingest"),
    ("lists", ["lpw_tau_lists*.sv"], "tau_lists"),
    ("lanes", ["lpw_tau_lanes*.sv"], "tau_lanes"),
    ("sums", ["lpw_tau_sums*.sv"], "tau_lanes"),
    ("resolve", ["lpw_tau_resolve*.sv", "lpw_tau_rank*.sv"], "tau_resolve"),
    ("egress", ["lpw_tau_egress*.sv"], "tau_egress"),
    ("control", ["lpw_tau_control*.sv", "lpw_tau_regfile*.sv", "lpw_tau_counters*.sv"], "dv/tau/tau_regs"),
]

# table, seed stem and id prefix of each block
BLOCKS = {
    "lpw": (TABLE, "lithophone-puppi-mutants", "m", UNITS),
    "pvf": (TABLE.with_name("pvf_mutants.tsv"), "lithophone-pvf-mutants", "p", PVF_UNITS),
    "jet": (TABLE.with_name("jet_mutants.tsv"), "lithophone-jet-mutants", "j", JET_UNITS),
    "tau": (TABLE.with_name("tau_mutants.tsv"), "lithophone-tau-mutants", "t", TAU_UNITS),
}

# blocks whose draws skip the lines that other blocks' tables already hold in shared files
SHARED_WITH = {"jet": ["lpw", "pvf"], "tau": ["lpw", "pvf", "jet"]}

SKIP_FIRST_WORDS = {
    "module", "endmodule", "import", "input", "output", "inout", "parameter", "localparam",
    "typedef", "logic", "wire", "reg", "bit", "int", "integer", "genvar", "function",
    "endfunction", "task", "endtask", "always_ff", "always_comb", "always_latch", "always",
    "for", "begin", "end", "else", "endcase", "endgenerate", "generate", "initial", "final",
    "assert", "assume", "cover", "property", "endproperty", "sequence", "endsequence",
}
SKIP_CALLS = re.compile(r"\$(display|error|fatal|info|warning|write|past|stable|rose|fell|isunknown)\b")
RESET_NAME = r"\b(?:\w+_)?(?:a?rst|p?reset)n?(?:_n)?(?:_\w+)?\b"
RESET_IF = re.compile(rf"^if\s*\(\s*!\s*{RESET_NAME}\s*\)")

# names that mark control logic, and names that mark data
CONTROL_WORDS = {
    "state", "count", "counter", "cnt", "valid", "ready", "strobe", "start", "enable", "en",
    "load", "phase", "pointer", "ptr", "cycle", "timer", "pending", "apply", "claim", "busy",
    "done", "first", "last", "occupancy", "active", "seq", "rst", "reset", "clear",
    "req", "ack", "write", "read", "tvalid", "tready", "tlast", "open", "close", "fire",
    "hold", "stall", "full", "empty", "sel", "select", "tick", "wait", "delay", "drop",
    "issue", "take", "resync", "reading", "swap", "flight", "use", "release", "discard",
    "step", "live", "seen", "access", "answer", "refuse", "pready", "pslverr", "psel",
    "penable", "strb", "addr", "life", "found", "error",
}
DATA_WORDS = {
    "data", "word", "words", "man", "exp", "sum", "alpha", "pt", "eta", "phi", "dr2", "deta",
    "dphi", "term", "terms", "weight", "median", "gain", "moment", "rms", "recip", "square",
    "product", "sig", "bin", "bins", "hist", "total", "chi", "frac", "distance", "log",
    "keep", "rank", "magnitude", "diff", "abs", "partial", "scaled", "position", "value",
    "rdata", "wdata", "entry", "entries", "table", "mantissa", "shift", "offset", "floor",
}
SUFFIXES = {"q", "d", "r", "next", "reg", "ff", "comb", "n", "async", "sync"}


# operators, each a rewrite of the first place on the line where it applies

def _matching_paren(text, open_index):
    depth = 0
    for index in range(open_index, len(text)):
        if text[index] == "(":
            depth += 1
        elif text[index] == ")":
            depth -= 1
            if depth == 0:
                return index
    return -1


def _condition(code):
    match = re.search(r"\bif\s*\(", code)
    if not match:
        return None
    close = _matching_paren(code, match.end() - 1)
    if close < 0:
        return None
    return match.end(), close


def invert_condition(code):
    span = _condition(code)
    if not span:
        return None
    start, close = span
    condition = code[start:close].strip()
    if re.fullmatch(rf"!\s*{RESET_NAME}", condition):
        return None
    simple = re.fullmatch(r"!\s*([\w.]+(\[[^\[\]]*\])*)", condition)
    inverted = simple.group(1) if simple else f"!({condition})"
    return code[:start] + inverted + code[close:]


def enable_to_one(code):
    span = _condition(code)
    if not span:
        return None
    start, close = span
    condition = code[start:close].strip()
    if not re.fullmatch(r"[A-Za-z_][\w.]*(\[[^\[\]]*\])*", condition) or re.search(RESET_NAME, condition):
        return None
    return code[:start] + "1'b1" + code[close:]


def _replace_first(code, pattern, replacement):
    match = re.search(pattern, code)
    if not match:
        return None
    return code[:match.start()] + replacement(match) + code[match.end():]


def eq_to_ne(code):
    return _replace_first(code, r"(?<![=!<>])==(?!=)", lambda m: "!=")


def ne_to_eq(code):
    return _replace_first(code, r"!=(?!=)", lambda m: "==")


def lt_to_le(code):
    return _replace_first(code, r"(?<![<])<(?![<=])", lambda m: "<=")


def gt_to_ge(code):
    return _replace_first(code, r"(?<![>=\-|])>(?![>=])", lambda m: ">=")


def ge_to_gt(code):
    return _replace_first(code, r"(?<![>])>=", lambda m: ">")


def plus_to_minus(code):
    return _replace_first(code, r"(?<=\S) \+ (?=\S)", lambda m: " - ")


def minus_to_plus(code):
    return _replace_first(code, r"(?<=[\w)\]]) - (?=\S)", lambda m: " + ")


_OPERAND = r"!?\s*(?:[\w.']+(?:\[[^\[\]]*\])*|\([^()]*\))"


def drop_term(code):
    pattern = r"\s*(?:&&|\|\|)\s*" + _OPERAND + r"(?=\s*(?:\)|;|&&|\|\||\?|$))"
    return _replace_first(code, pattern, lambda m: "")


def _literal_by_one(width, base, digits):
    value = int(digits.replace("_", ""), {"b": 2, "d": 10, "h": 16}[base])
    bits = int(width)
    changed = value + 1 if value + 1 < (1 << bits) else value - 1
    if base == "b":
        text = format(changed, "b")
    elif base == "h":
        text = format(changed, "x")
    else:
        text = str(changed)
    return f"{width}'{base}{text}"


def _outside_brackets(code, position):
    return code[:position].count("[") == code[:position].count("]")


def constant_by_one(code):
    for match in re.finditer(r"(?<![\w'])(\d+)'([bdh])([0-9a-fA-F_]+)\b", code):
        if _outside_brackets(code, match.start()):
            new = _literal_by_one(*match.groups())
            return code[:match.start()] + new + code[match.end():]
    for match in re.finditer(r"(?<![\w'.$])(\d+)(?![\w'.])", code):
        if _outside_brackets(code, match.start()):
            return code[:match.start()] + str(int(match.group(1)) + 1) + code[match.end():]
    return None


def _read_side(code):
    """Where the operands that a line reads begin: after its assignment, or at the condition."""
    span = _condition(code)
    if span:
        return span[0]
    assignment = re.match(r"\s*(?:assign\s+)?[\w.\[\]\s:+*^'-]+?\s*(?:<=|=)(?!=)", code)
    return assignment.end() if assignment else 0


def index_by_one(code):
    start = _read_side(code)
    match = re.compile(r"(?<=[\w\]])\[(\d+|[A-Za-z_]\w*)\]").search(code, start)
    if not match:
        return None
    index = match.group(1)
    if index.isdigit():
        new = str(int(index) - 1 if int(index) > 0 else 1)
    else:
        new = f"{index} ^ 1"
    return code[:match.start()] + f"[{new}]" + code[match.end():]


def shift_by_one(code):
    match = re.search(r"(<<<|>>>|<<|>>)\s*(\d+|[A-Za-z_]\w*)\b(?!\s*[\[(.'])", code)
    if not match:
        return None
    amount = match.group(2)
    new = str(int(amount) + 1) if amount.isdigit() else f"({amount} + 1)"
    return code[:match.start()] + f"{match.group(1)} {new}" + code[match.end():]


def reset_value(code):
    match = re.search(r"(<=\s*)('0|'1|\d+'[bdh][0-9a-fA-F_]+|\d+)(\s*;)", code)
    if not match:
        return None
    value = match.group(2)
    if value in ("'0", "'1"):
        new = "'1" if value == "'0" else "'0"
    elif "'" in value:
        new = _literal_by_one(*re.fullmatch(r"(\d+)'([bdh])(.+)", value).groups())
    else:
        new = str(int(value) + 1)
    return code[:match.start(2)] + new + code[match.end(2):]


OPERATORS = [
    ("invert_condition", invert_condition),
    ("enable_to_one", enable_to_one),
    ("eq_to_ne", eq_to_ne),
    ("ne_to_eq", ne_to_eq),
    ("lt_to_le", lt_to_le),
    ("gt_to_ge", gt_to_ge),
    ("ge_to_gt", ge_to_gt),
    ("plus_to_minus", plus_to_minus),
    ("minus_to_plus", minus_to_plus),
    ("drop_term", drop_term),
    ("constant_by_one", constant_by_one),
    ("index_by_one", index_by_one),
    ("shift_by_one", shift_by_one),
]
RESET_OPERATORS = [("reset_value", reset_value)]


# eligible lines

def split_comment(line):
    index = line.find("//")
    if index < 0:
        return line.rstrip(), ""
    return line[:index].rstrip(), line[index:]


def _names(text):
    return re.findall(r"\b[A-Za-z_][\w]*(?:\.[A-Za-z_]\w*)*", text)


def _name_class(name):
    parts = [_part_class(part) for part in name.lower().split(".")]
    if "control" in parts:
        return "control"
    return "datapath" if "datapath" in parts else None


def _part_class(part):
    words = [word for word in part.split("_") if word]
    while words and (words[-1] in SUFFIXES or words[-1].isdigit()):
        words.pop()
    if not words:
        return None
    if words[-1] in CONTROL_WORDS:
        return "control"
    if words[-1] in DATA_WORDS:
        return "datapath"
    if any(word in CONTROL_WORDS for word in words):
        return "control"
    if any(word in DATA_WORDS for word in words):
        return "datapath"
    return None


def line_class(path, code, in_reset):
    if in_reset or path.name.startswith("lpw_counter"):
        return "control"
    span = _condition(code)
    if span:
        subject = code[span[0]:span[1]]
    else:
        assignment = re.match(r"\s*(?:assign\s+)?([^=<>!]+?)\s*(?:<=|=)(?!=)", code)
        subject = assignment.group(1) if assignment else code
    classes = {_name_class(name) for name in _names(subject)} - {None}
    if not classes:
        classes = {_name_class(name) for name in _names(code)}
    return "control" if "control" in classes else "datapath"


def design_lines(lines):
    """Yield (line number, text, code) for every line of design logic.

    Comments, assertion statements, property and sequence blocks, and both
    branches of `ifdef and `ifndef SYNTHESIS, which only one of simulation and
    synthesis sees, are left out.
    """
    guards = []
    in_assertion = False
    in_property = False
    in_block_comment = False
    for number, line in enumerate(lines, 1):
        stripped = line.strip()
        if in_block_comment:
            in_block_comment = "*/" not in stripped
            continue
        if stripped.startswith("/*"):
            in_block_comment = "*/" not in stripped
            continue
        directive = re.match(r"`(ifdef|ifndef|endif)\b\s*(\w*)", stripped)
        if directive:
            kind, name = directive.groups()
            if kind != "endif":
                guards.append(name == "SYNTHESIS")
            elif guards:
                guards.pop()
            continue
        if any(guards):
            continue
        code, _ = split_comment(line)
        code_stripped = code.strip()
        if in_assertion:
            in_assertion = not code_stripped.endswith(";")
            continue
        if in_property:
            in_property = not re.match(r"end(property|sequence)\b", code_stripped)
            continue
        if not code_stripped or code_stripped.startswith("`"):
            continue
        if re.match(r"(property|sequence)\b", code_stripped):
            in_property = True
            continue
        labelled = re.match(r"\w+\s*:\s*(assert|assume|cover)\b", code_stripped)
        if re.match(r"(assert|assume|cover)\b", code_stripped) or labelled:
            in_assertion = not code_stripped.endswith(";")
            continue
        yield number, line, code


# lines whose logic reaches only assertions

DECLARATION_WORDS = {
    "module", "endmodule", "import", "input", "inout", "parameter", "localparam", "typedef",
    "logic", "wire", "reg", "bit", "int", "integer", "genvar", "function", "endfunction", "task",
    "endtask", "struct", "enum", "union",
}
IDENTIFIER = re.compile(r"(?<![\w$'.`])[A-Za-z_]\w*")
CONTROL_HEAD = re.compile(r"(?:unique0?\s+|priority\s+)?"
                          r"(?:if|case|casez|for|always_ff|always_comb|always_latch|always)\b\s*@?\s*(?=\()")
CASE_LABEL = re.compile(r"^(?:default|[\w'.]+(?:\s*,\s*[\w'.]+)*)\s*:(?!:)\s*")
STRUCTURE = re.compile(r"\b(?:begin|end|else|endcase|endgenerate)\b(?:\s*:\s*\w+)?")
ASSIGNMENT = re.compile(r"^(?:assign\s+)?(\{[^{}]*\}|[A-Za-z_]\w*(?:\[[^\[\]]*\]|\.\w+)*)\s*(?:<=|=)(?!=)")


def _statement(code):
    """The signals that the statement on a line assigns, and the names that the line reads."""
    text = code.strip()
    rest = re.sub(r"^(?:end\s+)?(?:else\s+)?", "", text)
    head = CONTROL_HEAD.match(rest)
    if head:
        close = _matching_paren(rest, head.end())
        rest = rest[close + 1:].strip() if close > 0 else ""
    else:
        rest = CASE_LABEL.sub("", rest, count=1)
    assignment = ASSIGNMENT.match(rest)
    if not assignment:
        return set(), set(IDENTIFIER.findall(text))
    left = assignment.group(1)
    if left.startswith("{"):
        targets = set(IDENTIFIER.findall(left))
    else:
        targets = {IDENTIFIER.match(left).group(0)}
    before = text[:len(text) - len(rest)]
    reads = set(IDENTIFIER.findall(before + " " + rest[assignment.end():]))
    return targets, reads | (set(IDENTIFIER.findall(left)) - targets)


def assertion_only_lines(lines):
    """Numbers of the design lines whose results reach only assertions.

    A signal is live when it is an output port, or when a live line or a line
    that assigns nothing reads it. A line is live when it assigns a live signal
    or governs (by indentation) a live line. Every other line that assigns or
    governs feeds only assertions, or nothing at all.
    """
    entries = []
    live_names = set()
    statement = None
    for number, line, code in design_lines(lines):
        stripped = code.strip()
        first = re.match(r"\w+", stripped)
        first_word = first.group(0) if first else ""
        if statement is not None:
            statement["reads"] |= set(IDENTIFIER.findall(stripped))
            statement["lines"].append(number)
            if stripped.endswith(";"):
                statement = None
            continue
        if first_word in ("output", "inout"):
            live_names.update(IDENTIFIER.findall(stripped)[-1:])
            continue
        if first_word in DECLARATION_WORDS or re.match(r"\w+_[te]\b\s*(\[|[A-Za-z_])", stripped):
            continue
        targets, reads = _statement(stripped)
        entry = {"lines": [number], "indent": len(line) - len(line.lstrip()), "code": stripped,
                 "targets": targets, "reads": reads, "governs": []}
        entries.append(entry)
        if targets and not stripped.endswith(";"):
            statement = entry

    for index, entry in enumerate(entries):
        if entry["targets"] or entry["code"].endswith(";"):
            continue
        for later in entries[index + 1:]:
            same_level = later["indent"] == entry["indent"] and re.match(r"(end|else)\b", later["code"])
            if later["indent"] <= entry["indent"] and not same_level:
                break
            entry["governs"].append(later)

    found = [entry for entry in entries if not entry["targets"] and not entry["governs"]
             and re.search(r"\w", STRUCTURE.sub("", entry["code"]))]
    while True:
        for entry in found:
            entry["live"] = True
            live_names |= entry["reads"]
        found = [entry for entry in entries if not entry.get("live")
                 and (entry["targets"] & live_names or any(item.get("live") for item in entry["governs"]))]
        if not found:
            break
    return {number for entry in entries
            if (entry["targets"] or entry["governs"]) and not entry.get("live")
            for number in entry["lines"]}


def eligible_lines(path):
    """Yield (line number, text, in_reset) for every line an operator may rewrite."""
    lines = path.read_text().splitlines()
    assertion_only = assertion_only_lines(lines)
    reset_indent = None
    for number, line, code in design_lines(lines):
        code_stripped = code.strip()
        indent = len(line) - len(line.lstrip())
        if reset_indent is not None and indent == reset_indent and code_stripped.startswith("end"):
            reset_indent = None
            continue
        first = re.match(r"[\w$]+", code_stripped)
        first_word = first.group(0) if first else ""
        if RESET_IF.match(code_stripped):
            reset_indent = indent
            continue
        if first_word in SKIP_FIRST_WORDS or SKIP_CALLS.search(code_stripped):
            continue
        if re.match(r"\w+_[te]\b\s*(\[|[A-Za-z_])", code_stripped):
            continue
        if code_stripped.startswith(".") or re.match(r"[A-Z]\w*\s*=[^=]", code_stripped):
            continue
        if re.search(r"\bbegin\s*:", code_stripped):
            continue
        if number in assertion_only:
            continue
        yield number, line, reset_indent is not None


def operators_for(code, in_reset):
    table = RESET_OPERATORS if in_reset else OPERATORS
    found = []
    for name, rewrite in table:
        new = rewrite(code)
        if new is not None and new != code:
            found.append((name, new))
    return found


def unit_files(globs):
    files = set()
    for pattern in globs:
        for path in (ROOT / "rtl").glob(pattern):
            if path.name.endswith("_pkg.sv"):
                continue
            files.add(path)
    return sorted(files)


def candidates(units, unit_list=UNITS):
    """Every eligible line of the chosen units, in a fixed order."""
    pool = []
    for unit, globs, test in unit_list:
        if unit not in units:
            continue
        for path in unit_files(globs):
            relative = path.relative_to(ROOT).as_posix()
            for number, line, in_reset in eligible_lines(path):
                code, comment = split_comment(line)
                choices = operators_for(code, in_reset)
                if not choices:
                    continue
                pool.append({
                    "unit": unit, "file": relative, "line": number, "text": line,
                    "code": code, "comment": comment, "choices": choices, "test": test,
                    "class": line_class(path, code, in_reset),
                })
    return pool


# the draw

def random_source(seed, size=1 << 20):
    """A fixed byte stream for shuf, so that the same seed gives the same draw."""
    blocks = size // hashlib.sha256().digest_size
    return b"".join(hashlib.sha256(f"{seed}:{counter}".encode()).digest() for counter in range(blocks))


def shuffle(keys, seed):
    with tempfile.NamedTemporaryFile() as source:
        source.write(random_source(seed))
        source.flush()
        result = subprocess.run(["shuf", f"--random-source={source.name}"], input="\n".join(keys) + "\n",
                                capture_output=True, text=True, check=True)
    return result.stdout.splitlines()


class Elaboration:
    """A scratch copy of rtl/ in which one mutant at a time is checked to elaborate."""

    def __init__(self, folder):
        self.root = Path(folder)
        shutil.copytree(ROOT / "rtl", self.root / "rtl")
        rtl = self.root / "rtl"
        names = sorted(path.name for path in rtl.glob("lpw_*.sv"))
        packages = [name for name in names if name.endswith("_pkg.sv") and name != "lpw_pkg.sv"]
        modules = [name for name in names if not name.endswith("_pkg.sv")]
        macros = sorted(f"rtl/macros/{path.name}" for path in (rtl / "macros").glob("*.sv"))
        self.files = ["rtl/lpw_pkg.sv"] + [f"rtl/{name}" for name in packages + modules] + macros
        if not self.passes():
            sys.exit("the unchanged RTL does not elaborate")

    def passes(self):
        result = subprocess.run(["slang", "--quiet", "--error-limit", "1"] + self.files, cwd=self.root,
                                capture_output=True, text=True)
        return result.returncode == 0

    def accepts(self, relative, number, new_line):
        path = self.root / relative
        original = path.read_text()
        lines = original.split("\n")
        lines[number - 1] = new_line
        path.write_text("\n".join(lines))
        try:
            return self.passes()
        finally:
            path.write_text(original)


def quotas(order, count, existing=()):
    """Rows per unit and class: units as even as their pools allow, classes half and half.

    A later draw counts the rows that the table already holds, so that the whole
    table is spread over the units and half of it is control logic. Ties go to
    the unit that comes first in the shuffled order.
    """
    units = list(dict.fromkeys(entry["unit"] for entry in order))
    available = {}
    for entry in order:
        key = (entry["unit"], entry["class"])
        available[key] = available.get(key, 0) + 1
    held = {unit: sum(1 for row in existing if row["unit"] == unit) for unit in units}
    held_control = {unit: sum(1 for row in existing if row["unit"] == unit and row["class"] == "control")
                    for unit in units}

    def pool_of(unit, kind=None):
        kinds = [kind] if kind else ["control", "datapath"]
        return sum(available.get((unit, item), 0) for item in kinds)

    share = {unit: 0 for unit in units}
    while sum(share.values()) < count:
        open_units = [unit for unit in units if share[unit] < pool_of(unit)]
        if not open_units:
            sys.exit(f"only {sum(share.values())} eligible lines for {count} rows")
        smallest = min(held[unit] + share[unit] for unit in open_units)
        share[next(unit for unit in open_units if held[unit] + share[unit] == smallest)] += 1

    control = {}
    for unit in units:
        least = share[unit] - pool_of(unit, "datapath")
        half = (held[unit] + share[unit]) // 2 - held_control[unit]
        control[unit] = min(pool_of(unit, "control"), share[unit], max(least, half, 0))
    existing_control = sum(1 for row in existing if row["class"] == "control")
    target = min(count, max(0, (len(existing) + count) // 2 - existing_control))
    for unit in units * count:
        total = sum(control.values())
        if total < target and control[unit] < min(share[unit], pool_of(unit, "control")):
            control[unit] += 1
        elif total > target and share[unit] - control[unit] < pool_of(unit, "datapath") and control[unit] > 0:
            control[unit] -= 1
    if sum(control.values()) != target:
        sys.exit("the pools cannot give half the rows in control logic")
    result = {}
    for unit in units:
        result[(unit, "control")] = control[unit]
        result[(unit, "datapath")] = share[unit] - control[unit]
    return result


def pick(pool, count, seed, elaboration, existing=()):
    """Walk one shuffled order of the pool and fill the quota of each unit and class."""
    by_key = {f"{entry['file']}:{entry['line']}": entry for entry in pool}
    order = [by_key[key] for key in shuffle(list(by_key), seed)]
    wanted = quotas(order, count, existing)
    chosen = []
    for entry in order:
        key = (entry["unit"], entry["class"])
        if sum(1 for item in chosen if (item["unit"], item["class"]) == key) >= wanted[key]:
            continue
        entry["operator"], entry["new"] = choose_operator(entry, seed)
        indent = entry["text"][:len(entry["text"]) - len(entry["text"].lstrip())]
        if elaboration.accepts(entry["file"], entry["line"], indent + entry["new"]):
            chosen.append(entry)
    return chosen


def choose_operator(entry, seed):
    digest = hashlib.sha256(f"{seed}:{entry['file']}:{entry['line']}".encode()).digest()
    name, new_code = entry["choices"][int.from_bytes(digest[:4], "big") % len(entry["choices"])]
    return name, (new_code + (" " + entry["comment"] if entry["comment"] else "")).strip()


def read_table(path):
    rows = []
    if not path.exists():
        return rows
    for line in path.read_text().splitlines():
        if not line or line.startswith("#"):
            continue
        fields = line.split("\t")
        if fields == COLUMNS:
            continue
        rows.append(dict(zip(COLUMNS, fields)))
    return rows


def format_rows(rows):
    return "".join("\t".join(str(row[column]) for column in COLUMNS) + "\n" for row in rows)


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--draw", type=int, default=1, help="draw number, 1 for the first draw")
    parser.add_argument("--count", type=int, default=30)
    parser.add_argument("--block", default="lpw", choices=sorted(BLOCKS))
    parser.add_argument("--units", default="")
    parser.add_argument("--table", type=Path, default=None)
    parser.add_argument("--print", action="store_true", help="print the rows, write nothing")
    parser.add_argument("--pool", action="store_true", help="print every eligible line and its class")
    args = parser.parse_args()

    table, seed_stem, prefix, unit_list = BLOCKS[args.block]
    args.table = args.table or table
    units = [unit.strip() for unit in args.units.split(",") if unit.strip()]
    units = units or [unit for unit, _, _ in unit_list]
    unknown = set(units) - {unit for unit, _, _ in unit_list}
    if unknown:
        sys.exit(f"unknown units: {', '.join(sorted(unknown))}")
    pool = candidates(units, unit_list)

    if args.pool:
        for entry in pool:
            names = ",".join(name for name, _ in entry["choices"])
            place = f"{entry['file']}:{entry['line']}"
            print(f"{entry['unit']}\t{entry['class']}\t{place}\t{names}\t{entry['text'].strip()}")
        return

    existing = read_table(args.table)
    if args.draw == 1 and existing:
        sys.exit(f"{args.table} already holds the first draw; a later draw takes --draw N")
    if args.draw > 1 and not existing:
        sys.exit(f"{args.table} has no first draw")
    if args.table.exists() and f"# draw {args.draw}:" in args.table.read_text():
        sys.exit(f"{args.table} already holds draw {args.draw}")
    taken = {(row["file"], row["old"]) for row in existing}
    for other in SHARED_WITH.get(args.block, []):
        taken |= {(row["file"], row["old"]) for row in read_table(BLOCKS[other][0])}
    pool = [entry for entry in pool if (entry["file"], entry["text"].strip()) not in taken]
    missing = set(units) - {entry["unit"] for entry in pool}
    if missing:
        sys.exit(f"no eligible lines in: {', '.join(sorted(missing))}")

    seed = f"{seed_stem}-{args.draw}"
    with tempfile.TemporaryDirectory() as folder:
        chosen = pick(pool, args.count, seed, Elaboration(folder), existing)
    if len(chosen) < args.count:
        sys.exit(f"only {len(chosen)} eligible lines for {args.count} rows")

    order = {unit: index for index, (unit, _, _) in enumerate(unit_list)}
    chosen.sort(key=lambda entry: (order[entry["unit"]], entry["file"], entry["line"]))
    # a removed row keeps its id, so numbering goes on past it
    removed = read_table(args.table.with_name(args.table.name.replace("mutants", "removed")))
    numbers = [int(row["id"][1:]) for row in existing + removed if re.fullmatch(rf"{prefix}\d+", row["id"])]
    first_id = 1 + max(numbers, default=0)
    rows = []
    for number, entry in enumerate(chosen, first_id):
        rows.append({
            "id": f"{prefix}{number:02d}", "unit": entry["unit"], "file": entry["file"], "line": entry["line"],
            "old": entry["text"].strip(), "new": entry["new"], "operator": entry["operator"],
            "test": entry["test"] if "/" in entry["test"] else f"dv/unit/{entry['test']}",
            "class": entry["class"],
        })

    heading = f"# draw {args.draw}: seed {seed}, {len(rows)} rows, units {' '.join(units)}\n"
    if args.print:
        sys.stdout.write(heading + format_rows(rows))
        return
    if existing:
        with args.table.open("a") as table:
            table.write(heading + format_rows(rows))
    else:
        args.table.write_text(NOTICE + "\n" + "\t".join(COLUMNS) + "\n" + heading + format_rows(rows))
    print(f"{len(rows)} rows written to {args.table}")


if __name__ == "__main__":
    main()
