#!/usr/bin/env python3
"""Draws lines of the RTL units and appends one mutant for each to the table.

usage: draw.py SEED COUNT [--units UNIT...] [--files FILE...]
       draw.py --list [--units UNIT...] [--files FILE...]

A unit is named by the test list in dv/tests that holds the test of its
files. --files narrows a draw to the named files of rtl/ within those units. Half of the lines are drawn from control logic and half from the
datapath, each with shuf on a random source of `yes SEED`. That source
repeats one short pattern, so two seeds often draw many of the same lines.
Lines already in the table are never drawn again.
"""

import argparse
import pathlib
import re
import subprocess
import sys
import tempfile

TABLE = pathlib.Path("dv/mutants/mutants.tsv")
COLUMNS = ["id", "file", "line", "class", "old", "new", "test"]

# every unit file and the test of its own unit that must catch its mutants;
# None marks a unit whose test list has not landed yet
UNIT_TESTS = {
    "pd_timebase.sv": "top_overload",
    "pd_ingress.sv": "top_overload",
    "pd_ingress_skid.sv": "top_overload",
    "pd_fifo.sv": "fifo_1",
    "pd_regs.sv": "regs_default_1",
    "pd_counters.sv": "regs_default_1",
    "pd_sat_counter.sv": "regs_default_1",
    "pd_packer.sv": "buffer_trigger_1",
    "pd_trace_ring.sv": "buffer_trigger_1",
    "pd_trace_buffer.sv": "buffer_trigger_1",
    "pd_checker.sv": "checker_rules_miss",
    "pd_drop_queue.sv": "checker_rules_miss",
    "pd_bank_table.sv": "checker_rules_miss",
    "pd_rank_table.sv": "checker_rules_miss",
    "pd_refresh_track.sv": "checker_rules_miss",
    "pd_raa_track.sv": "checker_rules_miss",
    "pd_bank_tracker.sv": "checker_rules_miss",
    "pd_rule_eval.sv": "checker_rules_miss",
    "pd_timing_checker.sv": "checker_rules_miss",
    "pd_margin_min.sv": "checker_rules_miss",
    "pd_lane_prep.sv": "checker_rules_miss",
    "pd_margin_lanes.sv": "checker_rules_miss",
    "pd_trace_path.sv": "merger_random",
    "pd_gap_tracker.sv": "merger_random",
    "pd_raw_format.sv": "merger_random",
    "pd_trace_fifo.sv": "merger_random",
    "pd_record_queue.sv": "merger_random",
    "pd_side_queue.sv": "merger_random",
    "pd_merge_buffer.sv": "merger_random",
    "pd_credit_count.sv": "merger_random",
    "pd_merge_leaf.sv": "merger_random",
    "pd_merge_node.sv": "merger_random",
    "pd_merger.sv": "merger_random",
    "pd_cross_table.sv": "checker_rules_miss",
    "pd_codec.sv": "codec_random_1",
    "pd_codec_format.sv": "codec_random_1",
    "pd_qualifier.sv": "qualifier_random_1",
    "pd_topk.sv": "topk_random_1",
    "pd_hotrow.sv": "hotrow_2",
    "pd_stats.sv": "top_stats_margin",
    "pd_merge_pair.sv": "top_random_1",
    "pd_axi_drain.sv": "top_axi_drain",
    "pd_axi_drain_regs.sv": "top_axi_drain",
    "pd_trigger.sv": "top_trig_directed",
    "pd_trig_seq.sv": "top_trig_directed",
    "pd_trig_table.sv": "top_trig_random_1",
    "pd_trig_loop.sv": "top_trig_random_1",
    "pd_trig_path.sv": "top_trig_random_1",
    "pd_trig_compare.sv": "top_trig_random_1",
    "pd_trig_regs.sv": "top_trig_random_1",
}

# wrappers with no logic of their own; packages are found by their keyword
WRAPPERS = {"pd_top.sv", "pd_sram_1p.sv"}

# last word of a signal name that marks control logic
CONTROL_WORDS = {
    "state", "enable", "en", "valid", "vld", "ready", "rdy", "ptr", "pointer",
    "count", "cnt", "level", "head", "tail", "full", "empty", "push", "pop",
    "req", "grant", "gnt", "ack", "busy", "done", "stall", "flush", "fire",
    "accept", "take", "sel", "select", "we", "freeze", "frozen", "armed",
    "wrap", "wrapped", "last", "first", "start", "stop", "end", "finish",
    "active", "pending", "hold", "seen", "idle", "due", "now", "hit", "match",
    "credit", "used", "free", "fill", "pad", "fits", "load", "mode", "phase",
    "capturing", "triggered", "settled", "clear", "present", "open", "write",
    "read", "issue", "commit", "event", "rise", "overflow", "capture", "retry",
    "advance", "trigger", "usable", "kill",
}
NAME_SUFFIXES = {"q", "d", "i", "o", "ni", "n", "next", "reg", "v"}

TOKEN = re.compile(r"""
    (?P<space>\s+)
  | (?P<string>"(?:\\.|[^"\\])*")
  | (?P<number>(?:\d[\d_]*)?'[sS]?[bBoOdDhH]\s*[0-9a-fA-FxXzZ_?]+|'[01xXzZ]|\d[\d_]*(?:\.\d+)?)
  | (?P<system>\$[A-Za-z_]\w*)
  | (?P<name>[A-Za-z_]\w*)
  | (?P<op><<<=|>>>=|<<=|>>=|===|!==|==\?|!=\?|\|->|\|=>|<<<|>>>|::|\+:|-:|->|
        \+\+|--|\+=|-=|\*=|/=|%=|&=|\|=|\^=|==|!=|<=|>=|&&|\|\||<<|>>|\*\*|
        ~&|~\||~\^|\^~|[-+*/%<>=!~&|^?:;,.(){}\[\]@#'`])
  | (?P<other>.)
""", re.VERBOSE)

ASSIGN_OPS = {"=", "<=", "+=", "-=", "|=", "&=", "^="}
OPERAND_ENDS = {")", "]", "}"}
KEYWORDS = {
    "if", "else", "begin", "end", "case", "casez", "casex", "endcase",
    "unique", "unique0", "priority", "for", "return", "assign", "default",
    "inside", "and", "or", "not",
}
CASE_WORDS = {"case", "casez", "casex"}
PROCEDURAL_STARTS = {"always", "always_ff", "always_comb", "always_latch",
                     "initial", "final"}


class Token:
    def __init__(self, kind, text, start):
        self.kind = kind
        self.text = text
        self.start = start
        self.end = start + len(text)
        self.masked = False
        self.depth = 0
        self.after_operand = False


def tokenize(code):
    tokens = []
    for match in TOKEN.finditer(code):
        if match.lastgroup != "space":
            tokens.append(Token(match.lastgroup, match.group(), match.start()))
    return tokens


def strip_comments(lines):
    """Returns the code of every line with comments blanked out."""
    code = []
    in_block = False
    for line in lines:
        out = []
        i = 0
        in_string = False
        while i < len(line):
            if in_block:
                close = line.find("*/", i)
                if close < 0:
                    out.append(" " * (len(line) - i))
                    i = len(line)
                else:
                    out.append(" " * (close + 2 - i))
                    i = close + 2
                    in_block = False
                continue
            char = line[i]
            if in_string:
                out.append(char)
                if char == "\\" and i + 1 < len(line):
                    out.append(line[i + 1])
                    i += 1
                elif char == '"':
                    in_string = False
            elif char == '"':
                in_string = True
                out.append(char)
            elif line.startswith("//", i):
                break
            elif line.startswith("/*", i):
                in_block = True
                out.append("  ")
                i += 1
            else:
                out.append(char)
            i += 1
        code.append("".join(out).rstrip())
    return code


def is_operand_end(token):
    if token is None:
        return False
    if token.kind in ("number", "string", "system"):
        return True
    if token.kind == "name":
        return token.text not in KEYWORDS
    return token.text in OPERAND_ENDS


def mark_groups(tokens, stack):
    """Sets depth and masking on tokens, continuing the bracket stack of the
    statement. Index and range expressions, cast widths and system function
    arguments are masked, because a fault there changes a width or breaks
    the build rather than the logic."""
    opened = []
    for index, token in enumerate(tokens):
        if token.text in ("(", "[", "{"):
            if token.text == "[":
                kind = "index"
            elif token.text == "(" and index > 0 and tokens[index - 1].kind == "system":
                kind = "system"
            else:
                kind = "group"
            stack.append(kind)
            opened.append((index, kind))
        token.depth = len(stack)
        token.masked = any(kind in ("index", "system", "cast") for kind in stack)
        if token.text in (")", "]", "}") and stack:
            stack.pop()
            start = opened.pop()[0] if opened else None
            following = tokens[index + 1] if index + 1 < len(tokens) else None
            if token.text == ")" and following is not None and following.text == "'" and start is not None:
                for inner in tokens[start:index + 1]:
                    inner.masked = True


def lvalue_end(tokens):
    """Index of the assignment operator after a leading lvalue, or -1."""
    i = 0
    if not tokens:
        return -1
    if tokens[0].text == "{":
        depth = 0
        while i < len(tokens):
            depth += tokens[i].text in ("{", "(", "[")
            depth -= tokens[i].text in ("}", ")", "]")
            i += 1
            if depth == 0:
                break
    elif tokens[0].kind == "name" and tokens[0].text not in KEYWORDS:
        i = 1
        while i < len(tokens):
            text = tokens[i].text
            if text == "[":
                depth = 0
                while i < len(tokens):
                    depth += tokens[i].text == "["
                    depth -= tokens[i].text == "]"
                    i += 1
                    if depth == 0:
                        break
            elif text in (".", "::") and i + 1 < len(tokens) and tokens[i + 1].kind == "name":
                i += 2
            else:
                break
    else:
        return -1
    if i < len(tokens) and tokens[i].text in ASSIGN_OPS:
        return i
    return -1


def signal_class(lvalue, one_bit):
    """Control when the assigned signal is one bit wide or is named as a
    state, enable, handshake, pointer or count."""
    plain = re.sub(r"\[[^\]]*\]", "", lvalue)
    names = re.findall(r"[A-Za-z_]\w*", plain)
    if not names:
        return "data"
    if names[0] in one_bit and len(names) == 1:
        return "control"
    words = [word for word in names[-1].lower().split("_") if word]
    while len(words) > 1 and words[-1] in NAME_SUFFIXES:
        words.pop()
    if words and words[-1] in CONTROL_WORDS:
        return "control"
    return "data"


# operators, tried in this order; each takes the unmasked tokens of the
# region and the line, and returns the new line or None
def binary(tokens, i):
    if i == 0:
        return tokens[0].after_operand
    return is_operand_end(tokens[i - 1])


def replace(line, token, text):
    return line[:token.start] + text + line[token.end:]


def swap_operator(old, new, need_binary=False):
    def apply(line, tokens, region):
        for i in region:
            token = tokens[i]
            if token.text == old and not token.masked and (not need_binary or binary(tokens, i)):
                return replace(line, token, new)
        return None
    return apply


def drop_unary(symbol):
    def apply(line, tokens, region):
        for i in region:
            token = tokens[i]
            if token.text == symbol and not token.masked and not binary(tokens, i):
                return line[:token.start] + line[token.end:]
        return None
    return apply


def plus_one_to_two(line, tokens, region):
    for i in region:
        token = tokens[i]
        if token.text != "+" or token.masked or not binary(tokens, i) or i + 1 >= len(tokens):
            continue
        number = tokens[i + 1]
        match = re.fullmatch(r"(\d*)'([bBdD])1|1", number.text)
        if number.kind != "number" or not match:
            continue
        if number.text == "1":
            return replace(line, number, "2")
        size = match.group(1)
        if size == "1":
            return replace(line, number, "2'd2")
        return replace(line, number, size + "'d2")
    return None


def swap_constant(line, tokens, region):
    for i in region:
        token = tokens[i]
        if token.text in ("1'b1", "1'b0") and not token.masked:
            return replace(line, token, "1'b0" if token.text == "1'b1" else "1'b1")
    return None


def swap_ternary(line, tokens, region):
    positions = [i for i in region if not tokens[i].masked]
    for i in positions:
        if tokens[i].text != "?":
            continue
        depth = tokens[i].depth
        nested = 0
        colon = None
        finish = None
        for j in range(i + 1, len(tokens)):
            token = tokens[j]
            if token.depth < depth or (token.depth == depth and token.text in (")", "]", "}")):
                finish = j
                break
            if token.depth != depth:
                continue
            if token.text == "?":
                nested += 1
            elif token.text == ":" and colon is None:
                if nested:
                    nested -= 1
                else:
                    colon = j
            elif token.text in (",", ";") and colon is not None:
                finish = j
                break
        if colon is None or finish is None or colon + 1 >= finish:
            continue
        first = line[tokens[i + 1].start:tokens[colon - 1].end]
        second = line[tokens[colon + 1].start:tokens[finish - 1].end]
        if first == second:
            continue
        return (line[:tokens[i + 1].start] + second + line[tokens[colon - 1].end:tokens[colon + 1].start]
                + first + line[tokens[finish - 1].end:])
    return None


OPERATORS = [
    swap_operator("==", "!="),
    swap_operator("!=", "=="),
    swap_operator("&&", "||"),
    swap_operator("||", "&&"),
    swap_operator("<=", "<"),
    swap_operator(">=", ">"),
    swap_operator("<", "<="),
    swap_operator(">", ">="),
    drop_unary("!"),
    drop_unary("~"),
    plus_one_to_two,
    swap_operator("+", "-", need_binary=True),
    swap_operator("-", "+", need_binary=True),
    swap_operator("&", "|", need_binary=True),
    swap_operator("|", "&", need_binary=True),
    swap_constant,
    swap_ternary,
]


def mutate(line, tokens, region):
    for operator in OPERATORS:
        new = operator(line, tokens, region)
        if new is not None and new != line:
            return new
    return None


def one_bit_signals(code):
    names = set()
    pattern = re.compile(r"^\s*(?:(?:input|output)\s+)?logic\s+([A-Za-z_]\w*)\s*[;,]?\s*$")
    function = re.compile(r"^\s*function\s+(?:automatic\s+)?logic\s+([A-Za-z_]\w*)\s*\(")
    for line in code:
        match = pattern.match(line) or function.match(line)
        if match:
            names.add(match.group(1))
    return names


def candidates(path):
    """Yields (line number, class, old text, new text) for every line of a
    module body that one operator of the list can change."""
    lines = path.read_text().splitlines()
    code = strip_comments(lines)
    one_bit = one_bit_signals(code)

    in_module = False
    in_header = False
    header_depth = 0
    skip_stack = []
    procedural = None
    function_name = None
    statement = None

    for number, (line, text) in enumerate(zip(lines, code), start=1):
        stripped = text.strip()

        # conditional compilation: the simulation-only parts hold assertions
        directive = re.match(r"`(ifdef|ifndef|elsif|else|endif)\b\s*(\w*)", stripped)
        if directive:
            word, macro = directive.groups()
            if word in ("ifdef", "ifndef"):
                simulation_only = macro == "SYNTHESIS" and word == "ifndef"
                synthesis_only = macro == "SYNTHESIS" and word == "ifdef"
                skip_stack.append([simulation_only, synthesis_only])
            elif word == "else" and skip_stack:
                skip_stack[-1][0] = skip_stack[-1][1]
            elif word == "elsif" and skip_stack:
                skip_stack[-1] = [False, False]
            elif word == "endif" and skip_stack:
                skip_stack.pop()
            continue
        if any(entry[0] for entry in skip_stack):
            continue

        tokens = tokenize(text)
        if not tokens:
            continue
        words = [token.text for token in tokens]

        # module header and body
        if not in_module:
            if "module" in words:
                in_module = True
                in_header = True
                header_depth = 0
            else:
                continue
        if in_header:
            for word in words:
                header_depth += word in ("(", "[", "{")
                header_depth -= word in (")", "]", "}")
                if word == ";" and header_depth == 0:
                    in_header = False
            continue
        if "endmodule" in words:
            in_module = False
            continue

        # procedural blocks and functions
        if words[0] == "function":
            opening = words.index("(") if "(" in words else len(words)
            names = [token.text for token in tokens[:opening] if token.kind == "name"]
            function_name = names[-1] if names else None
            continue
        if words[0] == "endfunction":
            function_name = None
            continue
        if words[0] in PROCEDURAL_STARTS:
            procedural = {"depth": 0, "opened": False}
        inside_code = procedural is not None or function_name is not None

        # every test would catch a fault in the reset condition
        if "rst_ni" in words:
            statement = None
            track_procedural(procedural, words)
            procedural = close_procedural(procedural)
            continue

        region, line_class, statement = classify(tokens, statement, inside_code, function_name, one_bit)
        track_procedural(procedural, words)
        procedural = close_procedural(procedural)
        if not region or "\t" in line:
            continue

        new = mutate(text, tokens, region)
        if new is None:
            continue
        indent = len(line) - len(line.lstrip())
        new_line = new + line[len(text):]
        yield number, line_class, line[indent:].rstrip(), new_line[indent:].rstrip()


def track_procedural(procedural, words):
    if procedural is None:
        return
    for word in words:
        if word in ("begin", "fork") or word in CASE_WORDS:
            procedural["depth"] += 1
            procedural["opened"] = True
        elif word in ("end", "join", "endcase"):
            procedural["depth"] -= 1
        elif word == ";" and not procedural["opened"]:
            procedural["depth"] = -1


def close_procedural(procedural):
    if procedural is None:
        return None
    if procedural["depth"] < 0 or (procedural["opened"] and procedural["depth"] == 0):
        return None
    return procedural


def classify(tokens, statement, inside_code, function_name, one_bit):
    """Returns the indices of the tokens that may change, the class of the
    line, and the state of the statement that goes on to the next line."""
    if statement is not None:
        mark_groups(tokens, statement["stack"])
        tokens[0].after_operand = statement["after_operand"]
        statement["after_operand"] = is_operand_end(tokens[-1])
        region = []
        for i, token in enumerate(tokens):
            if statement["kind"] == "assign" and token.text == ";" and token.depth == 0:
                return region, statement["class"], None
            if statement["kind"] == "cond" and token.text == ")" and token.depth == statement["open"]:
                return region, statement["class"], None
            region.append(i)
        return region, statement["class"], statement

    # leading end, else and case labels
    start = 0
    while start < len(tokens) and tokens[start].text in ("end", "else", "unique", "unique0", "priority"):
        start += 1
    rest = tokens[start:]
    if rest and inside_code:
        label = case_label_end(rest)
        if label >= 0:
            rest = rest[label + 1:]
            start += label + 1
    if not rest:
        return [], None, None
    first = rest[0].text

    stack = []
    mark_groups(tokens, stack)

    # conditions of if and case inside procedural code; loop headers and
    # generate conditions are left out, because a fault there mostly indexes
    # past an array or changes the structure
    if first in ("if",) or first in CASE_WORDS:
        if not inside_code or len(rest) < 2 or rest[1].text != "(":
            return [], None, None
        open_depth = rest[1].depth
        region = []
        for i in range(start + 2, len(tokens)):
            token = tokens[i]
            if token.text == ")" and token.depth == open_depth:
                return region, "control", None
            region.append(i)
        return region, "control", continued("cond", "control", stack, tokens, open_depth)

    # connections of instance inputs
    if first == "." and len(rest) > 2 and rest[1].kind == "name" and rest[2].text == "(":
        name = rest[1].text
        if not re.search(r"_n?i$", name):
            return [], None, None
        open_depth = rest[2].depth
        region = []
        for i in range(start + 3, len(tokens)):
            token = tokens[i]
            if token.text == ")" and token.depth == open_depth:
                return region, signal_class(name, one_bit), None
            region.append(i)
        line_class = signal_class(name, one_bit)
        return region, line_class, continued("cond", line_class, stack, tokens, open_depth)

    # continuous and procedural assignments, and function results
    if first == "assign":
        rest = rest[1:]
        start += 1
    elif first == "return" and function_name:
        region = list(range(start + 1, len(tokens)))
        return finish_assignment(tokens, region, signal_class(function_name, one_bit), stack)
    elif not inside_code:
        return [], None, None
    operator = lvalue_end(rest)
    if operator < 0:
        return [], None, None
    lvalue = " ".join(token.text for token in rest[:operator])
    region = list(range(start + operator + 1, len(tokens)))
    return finish_assignment(tokens, region, signal_class(lvalue, one_bit), stack)


def finish_assignment(tokens, region, line_class, stack):
    for position, i in enumerate(region):
        if tokens[i].text == ";" and tokens[i].depth == 0:
            return region[:position], line_class, None
    return region, line_class, continued("assign", line_class, stack, tokens, 0)


def continued(kind, line_class, stack, tokens, open_depth):
    return {"kind": kind, "class": line_class, "stack": stack, "open": open_depth,
            "after_operand": is_operand_end(tokens[-1])}


def case_label_end(tokens):
    """Index of the colon that ends a case item label, or -1."""
    depth = 0
    for i, token in enumerate(tokens):
        if token.text in ("(", "[", "{"):
            depth += 1
        elif token.text in (")", "]", "}"):
            depth -= 1
        elif depth == 0 and token.text in ASSIGN_OPS | {"?", ";"}:
            return -1
        elif depth == 0 and token.text == ":":
            if i + 1 < len(tokens) and tokens[i + 1].kind == "name" and tokens[i - 1].text == "begin":
                return -1
            return i
    return -1


def listed_tests():
    tests = {}
    for path in sorted(pathlib.Path("dv/tests").glob("*.list")):
        for line in path.read_text().splitlines():
            fields = line.split("#", 1)[0].split()
            if fields:
                tests[fields[0]] = path.stem
    return tests


def unit_files(units, tests, names=None):
    files = []
    problems = []
    for path in sorted(pathlib.Path("rtl").glob("pd_*.sv")):
        if path.name in WRAPPERS or (names is not None and path.name not in names):
            continue
        if re.search(r"^\s*package\b", path.read_text(), re.MULTILINE):
            continue
        if path.name not in UNIT_TESTS:
            problems.append(f"{path}: no unit test in the map of {sys.argv[0]}")
            continue
        test = UNIT_TESTS[path.name]
        unit = tests.get(test) if test else None
        if units is not None:
            if unit in units:
                files.append((path, test))
            continue
        if unit is None:
            problems.append(f"{path}: its unit test {test or '(none yet)'} is in no dv/tests/*.list")
            continue
        files.append((path, test))
    return files, problems


def read_table():
    rows = []
    if not TABLE.exists():
        sys.exit(f"{TABLE}: not found")
    for number, line in enumerate(TABLE.read_text().splitlines(), start=1):
        if not line.strip() or line.startswith("#"):
            continue
        fields = line.split("\t")
        if fields == COLUMNS:
            continue
        if len(fields) != len(COLUMNS):
            sys.exit(f"{TABLE}:{number}: expected {len(COLUMNS)} tab-separated fields")
        rows.append(dict(zip(COLUMNS, fields)))
    return rows


def shuffle(keys, count, seed):
    if count == 0:
        return []
    with tempfile.NamedTemporaryFile("w", suffix=".txt") as pool:
        pool.write("".join(key + "\n" for key in keys))
        pool.flush()
        result = subprocess.run(
            ["bash", "-c", 'shuf -n "$1" --random-source=<(yes -- "$2") "$3"', "shuf",
             str(count), str(seed), pool.name],
            check=True, capture_output=True, text=True)
    return result.stdout.split()


def main():
    parser = argparse.ArgumentParser(description="draw mutants into " + str(TABLE))
    parser.add_argument("seed", nargs="?")
    parser.add_argument("count", nargs="?", type=int)
    parser.add_argument("--units", nargs="+", help="only the units of these test lists")
    parser.add_argument("--files", nargs="+", help="only these files of rtl/")
    parser.add_argument("--list", action="store_true", help="print the candidate lines and stop")
    args = parser.parse_args()
    if not args.list and (args.seed is None or args.count is None or args.count <= 0):
        parser.error("a seed and a positive count are needed")

    tests = listed_tests()
    names = set(args.files) if args.files else None
    files, problems = unit_files(set(args.units) if args.units else None, tests, names)
    if problems:
        for problem in problems:
            print(problem, file=sys.stderr)
        sys.exit("draw stopped: add the test to the map or name the units with --units")
    if not files:
        sys.exit("no unit file to draw from")

    rows = read_table()
    taken_lines = {(row["file"], row["line"]) for row in rows}
    taken_text = {(row["file"], row["old"]) for row in rows}

    pools = {"control": {}, "data": {}}
    for path, test in files:
        for number, line_class, old, new in candidates(path):
            name = str(path)
            if (name, str(number)) in taken_lines or (name, old) in taken_text:
                continue
            pools[line_class][f"{name}:{number}"] = [name, str(number), line_class, old, new, test]

    if args.list:
        for line_class in ("control", "data"):
            for row in pools[line_class].values():
                print("\t".join(row))
        return

    control_count = (args.count + 1) // 2
    wanted = {"control": control_count, "data": args.count - control_count}
    for line_class, count in wanted.items():
        if len(pools[line_class]) < count:
            sys.exit(f"only {len(pools[line_class])} {line_class} lines are left, {count} wanted")

    numbers = [int(row["id"].lstrip("m")) for row in rows if re.fullmatch(r"m\d+", row["id"])]
    next_id = max(numbers, default=0) + 1
    drawn = []
    for line_class in ("control", "data"):
        for key in shuffle(list(pools[line_class]), wanted[line_class], args.seed):
            drawn.append([f"m{next_id:03d}"] + pools[line_class][key])
            next_id += 1

    with TABLE.open("a") as table:
        units = " ".join(sorted(args.units)) if args.units else "all units"
        if args.files:
            units += " (" + " ".join(sorted(args.files)) + ")"
        table.write(f"# draw with seed {args.seed}, {args.count} lines, {units}\n")
        for row in drawn:
            table.write("\t".join(row) + "\n")
    for row in drawn:
        print("\t".join(row))


if __name__ == "__main__":
    main()
