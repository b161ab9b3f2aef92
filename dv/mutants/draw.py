#!/usr/bin/env python3
# Mutant draw

import argparse
import fnmatch
import hashlib
import re
import subprocess
import sys
import tempfile
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]

# Files of each unit and the testbench of each file, first match wins.
# An empty test marks a unit whose tests are not named yet.
FILE_MAP = [
    ("rtl/common/pgn_ram_*.sv", "common", "ram"),
    ("rtl/common/pgn_fifo*.sv", "common", "fifo"),
    ("rtl/common/pgn_skid.sv", "common", "fifo"),
    ("rtl/common/pgn_rr_arb.sv", "common", "arb"),
    ("rtl/common/pgn_credit.sv", "common", "credit"),
    ("rtl/common/pgn_reset_sync.sv", "common", "rstsync"),
    ("rtl/mem/*.sv", "mem", "mem_engine"),
    ("rtl/cache/*.sv", "cache", "enc_cache"),
    ("rtl/cmd/*.sv", "cmd", "cmd_proc"),
    ("rtl/engine/pgn_func_unit.sv", "func", "func"),
    ("rtl/engine/gemm/*.sv", "gemm", "gemm"),
    ("rtl/engine/routed/pgn_scatter.sv", "routed", "scatter"),
    ("rtl/engine/routed/pgn_mpu*.sv", "routed", "mpu"),
    ("rtl/engine/routed/pgn_gather*.sv", "routed", "mpu"),
    ("rtl/engine/routed/*.sv", "routed", "routed"),
    ("rtl/engine/edge/*.sv", "edge", "edge_proc"),
    ("rtl/engine/seq/pgn_feature_buf.sv", "seq", "feature_buf"),
    ("rtl/engine/seq/pgn_gvec_store.sv", "seq", "feature_buf"),
    ("rtl/engine/seq/*.sv", "seq", "engine_seq"),
    ("rtl/engine/pgn_engine.sv", "seq", "engine"),
    ("rtl/host/*.sv", "host", ""),
    ("rtl/wbuf/*.sv", "host", ""),
]

COLUMNS = ["id", "unit", "file", "line", "kind", "operator", "old", "new", "test", "status", "note"]
NOTE = "deliberate test bug"

OPERATORS = ["relational", "logical", "bitwise", "arithmetic", "constant", "invert", "flip", "drop"]

# Words of a target name that make its assignment control logic
CONTROL_WORDS = {
    "valid", "vld", "ready", "rdy", "state", "fsm", "count", "counter", "cnt",
    "ptr", "pointer", "head", "tail", "grant", "gnt", "req", "request", "credit",
    "flag", "enable", "en", "we", "re", "wen", "ren", "full", "empty", "busy", "done",
    "start", "stall", "pending", "ack", "push", "pop", "fire", "hit", "miss", "match",
    "last", "first", "idle", "active", "lock", "locked", "flush", "kill", "wait",
    "timer", "watchdog", "level", "occupancy", "alloc", "free", "phase", "err",
    "error", "fault", "overflow", "sel", "select", "load", "clear", "clr",
    "irq", "stop", "issue", "retire", "commit", "ok", "take", "release",
    "owner", "inflight", "outstanding", "reserved", "sticky", "epoch", "turn", "win",
    "final", "eligible", "open", "blocked", "held", "waiting",
}
CONTROL_SUFFIXES = ("ptr", "cnt", "count", "valid", "vld", "ready", "rdy", "state",
                    "credit", "grant", "gnt", "flag", "busy", "full", "empty")

DECL_KEYWORDS = {
    "logic", "bit", "reg", "wire", "int", "integer", "byte", "shortint", "longint",
    "automatic", "static", "const", "var", "localparam", "parameter", "typedef",
    "genvar", "signed", "unsigned", "real", "string", "type", "struct", "enum",
}
KEYWORDS = DECL_KEYWORDS | {
    "assign", "always", "always_ff", "always_comb", "always_latch", "begin", "end",
    "if", "else", "case", "casez", "casex", "endcase", "default", "for", "foreach",
    "while", "repeat", "forever", "return", "unique", "unique0", "priority", "inside",
    "function", "endfunction", "task", "endtask", "initial", "final", "module",
    "endmodule", "generate", "endgenerate", "posedge", "negedge", "or", "fork", "join",
    "join_any", "join_none",
}

TOKEN_RE = re.compile(
    r"""
      (?P<space>[ \t\r\f]+)
    | (?P<newline>\n)
    | (?P<comment>//[^\n]*|/\*.*?\*/)
    | (?P<string>"(?:\\.|[^"\\\n])*")
    | (?P<directive>`\w+)
    | (?P<number>(?:\d[\d_]*)?'[sS]?[bBoOdDhH][0-9a-fA-FxXzZ?_]+|'[01xXzZ](?![\w'])|\d[\d_]*(?:\.\d+)?)
    | (?P<ident>[A-Za-z_][\w$]*|\\\S+)
    | (?P<system>\$[\w$]+)
    | (?P<op><<<=|>>>=|===|!==|==\?|!=\?|<<<|>>>|<->|<<=|>>=|\+=|-=|\*=|/=|%=|&=|\|=|\^=
             |==|!=|<=|>=|&&|\|\||<<|>>|->|\+\+|--|\+:|-:|::|\*\*|~&|~\||~\^|\^~|'\{|'\(|.)
    """,
    re.X | re.S,
)

ASSIGN_OPS = {"=", "<=", "+=", "-=", "*=", "/=", "%=", "&=", "|=", "^=", "<<=", ">>=", "<<<=", ">>>="}
RELATIONAL = {"==": "!=", "!=": "==", "<": ">=", ">=": "<", ">": "<=", "<=": ">"}
PRECEDENCE = {
    "*": 11, "/": 11, "%": 11, "+": 10, "-": 10, "<<": 9, ">>": 9, "<<<": 9, ">>>": 9,
    "<": 8, "<=": 8, ">": 8, ">=": 8, "==": 7, "!=": 7, "===": 7, "!==": 7,
    "&": 6, "^": 5, "~^": 5, "^~": 5, "|": 4, "&&": 3, "||": 2, "?": 1, ":": 1,
}
OPEN = {"(": ")", "[": "]", "{": "}", "'{": "}", "'(": ")"}
CLOSE = {")", "]", "}"}
OPERAND_END = {"ident", "number", "system", "directive", "string"}


class Token:
    def __init__(self, kind, text, line, col):
        self.kind = kind
        self.text = text
        self.line = line
        self.col = col
        self.end = col + len(text)


class Part:
    """An expression of one statement that mutants may touch."""

    def __init__(self, role, first, last, process):
        self.role = role
        self.first = first
        self.last = last
        self.process = process
        self.target = None
        self.operator = "="
        self.control = False
        self.shadowed = False


def tokenize(text):
    tokens = []
    line = 1
    col = 0
    for match in TOKEN_RE.finditer(text):
        kind = match.lastgroup
        value = match.group()
        if kind not in ("space", "newline", "comment"):
            tokens.append(Token(kind, value, line, col))
        newlines = value.count("\n")
        if newlines:
            line += newlines
            col = len(value) - value.rfind("\n") - 1
        else:
            col += len(value)
    return tokens


def is_control_name(words):
    for word in words:
        word = word.lower().rstrip("0123456789")
        singular = word[:-1] if word.endswith("s") else word
        if word in CONTROL_WORDS or singular in CONTROL_WORDS:
            return True
        if any(word.endswith(suffix) or singular.endswith(suffix) for suffix in CONTROL_SUFFIXES):
            return True
    return False


class Parser:
    def __init__(self, tokens, skip_reset=False):
        self.tokens = tokens
        self.skip_reset = skip_reset
        self.parts = []
        self.conditions = []
        self.process_control = {}
        self.process = 0
        self.single_bits = self.find_single_bits()
        self.spans = []
        self.functions = {}

    def text(self, index):
        return self.tokens[index].text if index < len(self.tokens) else ""

    def match_close(self, index):
        return match_close_tokens(self.tokens, index)

    def find_depth0(self, index, stops):
        depth = 0
        while index < len(self.tokens):
            text = self.tokens[index].text
            if depth == 0 and text in stops:
                return index
            if text in OPEN:
                depth += 1
            elif text in CLOSE:
                depth -= 1
            index += 1
        return len(self.tokens)

    def skip_label(self, index):
        if self.text(index) == ":" and index + 1 < len(self.tokens):
            return index + 2
        return index

    def add(self, role, first, last, target=None):
        if first > last:
            return
        part = Part(role, first, last, self.process)
        part.target = target
        self.parts.append(part)
        return part

    def find_single_bits(self):
        names = set()
        for index, token in enumerate(self.tokens):
            if token.text not in ("logic", "bit", "reg", "wire"):
                continue
            index += 1
            while self.text(index) in ("signed", "unsigned"):
                index += 1
            while index < len(self.tokens) and self.tokens[index].kind == "ident" \
                    and self.text(index) not in KEYWORDS:
                names.add(self.text(index))
                while self.text(index + 1) == "[":
                    index = self.match_close(index + 1)
                if self.text(index + 1) != ",":
                    break
                index += 2
        return names

    def run(self):
        index = 0
        while index < len(self.tokens):
            text = self.tokens[index].text
            if self.tokens[index].kind == "directive":
                index = self.skip_directive(index)
            elif text == "assign":
                self.process += 1
                start = index
                index = self.continuous(index + 1)
                self.spans.append((start, index))
            elif text in ("always", "always_ff", "always_comb", "always_latch"):
                self.process += 1
                start = index
                index = self.statement(self.skip_event(index + 1), True)
                self.spans.append((start, index))
            elif text in ("function", "task"):
                self.process += 1
                index = self.subprogram(index)
            elif text in ("initial", "final"):
                self.process += 1
                index = self.statement(index + 1, False)
            elif text in ("property", "sequence", "covergroup"):
                closer = {"property": "endproperty", "sequence": "endsequence", "covergroup": "endgroup"}[text]
                while index < len(self.tokens) and self.text(index) != closer:
                    index += 1
                index += 1
            elif text in ("assert", "assume", "cover"):
                index = self.find_depth0(index, {";"}) + 1
            else:
                index += 1
        self.drop_constant_functions()

        # Find counters, which add to themselves, and flags, which take one-bit constants
        inferred = set()
        for part in self.parts:
            if part.target is None or part.role != "assign":
                continue
            texts = [self.tokens[index].text for index in range(part.first, part.last + 1)]
            if part.target[1] in texts and ("+" in texts or "-" in texts):
                inferred.add(part.target[1])
            if len(texts) == 1 and re.fullmatch(r"1'[bBdDhH][01]", texts[0]):
                inferred.add(part.target[1])

        # Classify targets, then conditions by their process
        for part in self.parts:
            if part.target is not None:
                words, root = part.target
                part.control = is_control_name(words) or root in self.single_bits or root in inferred
                if part.control:
                    self.process_control[part.process] = True
        for part in self.parts:
            if part.role in ("condition", "label", "return"):
                part.control = self.process_control.get(part.process, False)
        return self.parts

    def skip_directive(self, index):
        line = self.tokens[index].line
        if self.tokens[index].text in ("`ifdef", "`ifndef", "`elsif", "`undef", "`include",
                                       "`define", "`timescale", "`default_nettype"):
            while index < len(self.tokens) and self.tokens[index].line == line:
                index += 1
            return index
        return index + 1

    def skip_event(self, index):
        if self.text(index) == "@":
            index += 1
            if self.text(index) == "(":
                return self.match_close(index) + 1
            return index + 1
        return index

    def continuous(self, index):
        end = self.find_depth0(index, {";"})
        while index < end:
            equals = self.find_depth0(index, {"=", ";"})
            if equals >= end:
                break
            comma = min(self.find_depth0(equals + 1, {",", ";"}), end)
            self.add("assign", equals + 1, comma - 1, self.target(index, equals))
            index = comma + 1
        return end + 1

    def subprogram(self, index):
        name_index = self.find_depth0(index, {"(", ";"}) - 1
        name = self.text(name_index)
        closer = "endfunction" if self.text(index) == "function" else "endtask"
        start = index
        index = self.find_depth0(index, {";"}) + 1
        if is_control_name(name.split("_")):
            self.process_control[self.process] = True
        while index < len(self.tokens) and self.text(index) != closer:
            index = self.statement(index, True)
        self.functions[name] = (self.process, start, index)
        return self.skip_label(index + 1)

    def drop_constant_functions(self):
        """Leave out functions that only size parameters, since a fault there stops elaboration."""
        calls = {name: [] for name in self.functions}
        for index, token in enumerate(self.tokens):
            if token.text in calls and self.text(index + 1) == "(":
                calls[token.text].append(index)
        runtime = set()
        changed = True
        while changed:
            changed = False
            spans = self.spans + [self.functions[name][1:] for name in runtime]
            for name, sites in calls.items():
                if name not in runtime and any(first <= site <= last for site in sites for first, last in spans):
                    runtime.add(name)
                    changed = True
        constant = {self.functions[name][0] for name in self.functions if name not in runtime}
        self.parts = [part for part in self.parts if part.process not in constant]
        self.conditions = [pair for pair in self.conditions if pair[2] not in constant]

    def target(self, first, last):
        words = []
        root = None
        depth = 0
        for index in range(first, last):
            token = self.tokens[index]
            if token.text in OPEN:
                depth += 1
            elif token.text in CLOSE:
                depth -= 1
            elif depth == 0 and token.kind == "ident":
                words.extend(word for word in token.text.split("_") if word)
                if root is None:
                    root = token.text
        return words, root

    def mark_shadowed(self, block):
        """Drop constant defaults that a later unconditional assignment of the block overwrites."""
        for position, part in enumerate(block):
            if part.first != part.last or self.tokens[part.first].kind != "number":
                continue
            for later in block[position + 1:]:
                texts = [self.text(index) for index in range(later.first, later.last + 1)]
                if later.target[1] == part.target[1] and later.operator in ("=", "<=") \
                        and part.target[1] not in texts:
                    part.shadowed = True

    def is_reset_test(self, first, last):
        texts = [self.text(index) for index in range(first, last + 1)]
        while texts and texts[0] in ("!", "~"):
            texts.pop(0)
        return len(texts) == 1 and re.match(r"(rst|reset)", texts[0]) is not None

    def is_declaration(self, first, last):
        head = self.text(first)
        if head in DECL_KEYWORDS:
            return True
        if self.tokens[first].kind != "ident" or head in KEYWORDS:
            return False
        index = first + 1
        while self.text(index) == "::" and self.tokens[index + 1].kind == "ident":
            index += 2
        while self.text(index) == "[":
            index = self.match_close(index) + 1
        return index <= last and self.tokens[index].kind == "ident" and self.text(index) not in KEYWORDS

    def statement(self, index, live, sink=None):
        if index >= len(self.tokens):
            return index
        text = self.text(index)
        if text == "begin":
            block = []
            index = self.skip_label(index + 1)
            while index < len(self.tokens) and self.text(index) != "end":
                index = self.statement(index, live, block)
            self.mark_shadowed(block)
            if sink is not None:
                sink.extend(block)
            return self.skip_label(index + 1)
        if text in ("unique", "unique0", "priority"):
            return self.statement(index + 1, live)
        if text == "if":
            close = self.match_close(index + 1)
            reset = self.is_reset_test(index + 2, close - 1)
            if live and not reset:
                self.add("condition", index + 2, close - 1)
                self.conditions.append((index + 1, close, self.process))
            index = self.statement(close + 1, live and not (reset and self.skip_reset))
            if self.text(index) == "else":
                index = self.statement(index + 1, live)
            return index
        if text in ("case", "casez", "casex"):
            close = self.match_close(index + 1)
            if live:
                self.add("condition", index + 2, close - 1)
            index = close + 1
            if self.text(index) == "inside":
                index += 1
            while index < len(self.tokens) and self.text(index) != "endcase":
                if self.text(index) == "default":
                    index += 1
                    if self.text(index) == ":":
                        index += 1
                else:
                    colon = self.find_depth0(index, {":"})
                    if live:
                        self.add("label", index, colon - 1)
                    index = colon + 1
                index = self.statement(index, live)
            return index + 1
        if text in ("for", "foreach"):
            return self.statement(self.match_close(index + 1) + 1, live, sink)
        if text in ("while", "repeat"):
            return self.statement(self.match_close(index + 1) + 1, live)
        if text == "forever":
            return self.statement(index + 1, live)
        if text == ";":
            return index + 1
        end = self.find_depth0(index, {";"})
        if text == "return":
            if live:
                self.add("return", index + 1, end - 1)
            return end + 1
        if self.tokens[index].kind == "system" or text in ("assert", "assume", "cover"):
            return end + 1
        if not live or self.is_declaration(index, end - 1):
            return end + 1
        operator = self.find_depth0(index, ASSIGN_OPS | {";"})
        if operator < end:
            part = self.add("assign", operator + 1, end - 1, self.target(index, operator))
            if part is not None:
                part.operator = self.text(operator)
            if sink is not None and part is not None:
                sink.append(part)
            if self.text(operator) in ("+=", "-=", "|=", "&="):
                self.add("compound", operator, operator, self.target(index, operator))
        return end + 1


def literal_value(text):
    match = re.fullmatch(r"(\d[\d_]*)?'([sS]?)([bBoOdDhH])([0-9a-fA-F_]+)", text)
    if match:
        size = int(match.group(1).replace("_", "")) if match.group(1) else None
        base = {"b": 2, "o": 8, "d": 10, "h": 16}[match.group(3).lower()]
        digits = match.group(4).replace("_", "")
        return size, base, int(digits, base), match
    if re.fullmatch(r"\d[\d_]*", text):
        return None, 10, int(text.replace("_", "")), None
    return None


def increment_literal(text):
    parsed = literal_value(text)
    if parsed is None:
        return None
    size, base, value, match = parsed
    value += 1
    if size is not None and value >= (1 << size):
        return None
    if match is None:
        return str(value)
    digits = match.group(4).replace("_", "")
    spelled = {2: "b", 8: "o", 10: "d", 16: "x"}[base]
    new_digits = format(value, spelled).zfill(len(digits))
    if match.group(4).isupper():
        new_digits = new_digits.upper()
    return text[: match.start(4)] + new_digits


def flip_literal(text):
    match = re.fullmatch(r"(1'[bBhHdD]|')([01])", text)
    if not match:
        return None
    return match.group(1) + ("1" if match.group(2) == "0" else "0")


class Site:
    def __init__(self, operator, line, start, end, new):
        self.operator = operator
        self.line = line
        self.start = start
        self.end = end
        self.new = new


def operand_end(tokens, index):
    """Index of the last token of the operand that starts at index, or None."""
    while index < len(tokens) and tokens[index].text in ("!", "~", "-", "&", "|", "^"):
        index += 1
    if index >= len(tokens):
        return None
    token = tokens[index]
    if token.text in ("(", "{", "'{"):
        index = match_close_tokens(tokens, index)
    elif token.kind in OPERAND_END:
        if index + 1 < len(tokens) and tokens[index + 1].text == "(" and token.kind in ("ident", "system"):
            index = match_close_tokens(tokens, index + 1)
    else:
        return None
    while index + 1 < len(tokens):
        follow = tokens[index + 1].text
        if follow in ("[", "'("):
            index = match_close_tokens(tokens, index + 1)
        elif follow in (".", "::") and index + 2 < len(tokens) and tokens[index + 2].kind == "ident":
            index += 2
        else:
            break
    return index


def match_close_tokens(tokens, index):
    depth = 0
    while index < len(tokens):
        if tokens[index].text in OPEN:
            depth += 1
        elif tokens[index].text in CLOSE:
            depth -= 1
            if depth == 0:
                return index
        index += 1
    return len(tokens) - 1


def find_sites(tokens, parts, conditions, lines):
    sites = []
    for part in parts:
        if part.shadowed:
            continue
        if part.role == "compound":
            token = tokens[part.first]
            swap = {"+=": ("arithmetic", "-="), "-=": ("arithmetic", "+="),
                    "|=": ("bitwise", "&="), "&=": ("bitwise", "|=")}[token.text]
            sites.append(Site(swap[0], token.line, token.col, token.end, swap[1]))
            continue

        # Mark brackets, replication counts and cast widths, where sizes live
        sized = set()
        depth = 0
        for index in range(part.first, part.last + 1):
            text = tokens[index].text
            if text == "[":
                depth += 1
            elif text == "]":
                depth -= 1
            elif depth > 0:
                sized.add(index)
            if text == "'(" and index > part.first and tokens[index - 1].text == ")":
                opener = index - 1
                level = 0
                while opener >= part.first:
                    if tokens[opener].text == ")":
                        level += 1
                    elif tokens[opener].text == "(":
                        level -= 1
                        if level == 0:
                            break
                    opener -= 1
                sized.update(range(opener, index))

        for index in range(part.first, part.last + 1):
            token = tokens[index]
            text = token.text
            before = tokens[index - 1] if index > 0 else None
            after = tokens[index + 1].text if index + 1 < len(tokens) else ""
            binary = before is not None and (before.kind in OPERAND_END or before.text in CLOSE) \
                and before.text not in KEYWORDS
            if text in RELATIONAL:
                sites.append(Site("relational", token.line, token.col, token.end, RELATIONAL[text]))
            elif text in ("&&", "||"):
                sites.append(Site("logical", token.line, token.col, token.end, "||" if text == "&&" else "&&"))
            elif text in ("&", "|") and binary:
                sites.append(Site("bitwise", token.line, token.col, token.end, "|" if text == "&" else "&"))
            elif text in ("+", "-") and binary and index not in sized:
                sites.append(Site("arithmetic", token.line, token.col, token.end, "-" if text == "+" else "+"))
            if token.kind == "number" and index not in sized:
                flipped = flip_literal(text)
                if flipped:
                    sites.append(Site("flip", token.line, token.col, token.end, flipped))
                elif after not in ("{", "'(") and not re.fullmatch(r"1'[bBhHdD][01]", text):
                    bumped = increment_literal(text)
                    if bumped:
                        sites.append(Site("constant", token.line, token.col, token.end, bumped))
            if text in ("+", "|", "||") and binary and index not in sized:
                last = operand_end(tokens, index + 1)
                if last is None or last > part.last or tokens[last].line != token.line:
                    continue
                follow = tokens[last + 1].text if last + 1 < len(tokens) else ";"
                if follow in (";", ")", "}", ",", "?", ":") or \
                        (follow in PRECEDENCE and PRECEDENCE[follow] <= PRECEDENCE[text]):
                    line_text = lines[token.line - 1]
                    start = token.col
                    while start > 0 and line_text[start - 1] in " \t" and line_text[:start].strip():
                        start -= 1
                    end = tokens[last].end
                    if not line_text[:start].strip():
                        while end < len(line_text) and line_text[end] in " \t":
                            end += 1
                    sites.append(Site("drop", token.line, start, end, ""))

    for opener, closer, _ in conditions:
        first = tokens[opener]
        last = tokens[closer]
        if first.line == last.line:
            inner = lines[first.line - 1][first.end:last.col]
            sites.append(Site("invert", first.line, first.col, last.end, "(!(" + inner + "))"))
    return sites


def scan_file(path, skip_reset):
    text = path.read_text()
    lines = text.split("\n")
    tokens = tokenize(text)
    parser = Parser(tokens, skip_reset)
    parts = parser.run()
    sites = find_sites(tokens, parts, parser.conditions, lines)

    # Classify each line by the parts that touch it
    control_lines = set()
    for part in parts:
        if part.control:
            control_lines.update(range(tokens[part.first].line, tokens[part.last].line + 1))

    candidates = {}
    for site in sites:
        line_text = lines[site.line - 1]
        new_text = line_text[: site.start] + site.new + line_text[site.end:]
        if new_text.strip() == line_text.strip() or not new_text.strip():
            continue
        entry = candidates.setdefault(site.line, {
            "line": site.line,
            "old": line_text.strip(),
            "kind": "control" if site.line in control_lines else "data",
            "sites": {},
        })
        entry["sites"].setdefault(site.operator, []).append((site.start, site.end, new_text.strip()))
    return [candidates[line] for line in sorted(candidates)]


def unit_files():
    result = []
    for path in sorted((ROOT / "rtl").rglob("*.sv")):
        relative = path.relative_to(ROOT).as_posix()
        if relative.endswith("_checker.sv") or relative.endswith("_pkg.sv"):
            continue
        if "/macro_models/" in relative:
            continue
        title = path.read_text().split("\n", 1)[0].lower()
        if "generated" in title:
            continue
        for pattern, unit, test in FILE_MAP:
            if fnmatch.fnmatch(relative, pattern):
                result.append((relative, unit, test))
                break
    return result


def random_source(label, directory):
    path = Path(directory) / (hashlib.sha256(label.encode()).hexdigest()[:16] + ".bin")
    with open(path, "wb") as stream:
        for counter in range(2048):
            stream.write(hashlib.sha256(f"{label}/{counter}".encode()).digest())
    return path


def shuf(items, count, label, directory):
    if count <= 0 or not items:
        return []
    source = random_source(label, directory)
    result = subprocess.run(
        ["shuf", "-n", str(count), f"--random-source={source}"],
        input="".join(item + "\n" for item in items),
        capture_output=True, text=True, check=True,
    )
    return result.stdout.splitlines()


def allocate(total, weights):
    """Largest-remainder split of total over weights."""
    weight_sum = sum(weights.values())
    if total <= 0 or weight_sum == 0:
        return {key: 0 for key in weights}
    shares = {key: total * weight / weight_sum for key, weight in weights.items()}
    result = {key: int(share) for key, share in shares.items()}
    order = sorted(weights, key=lambda key: (-(shares[key] - result[key]), key))
    for key in order[: total - sum(result.values())]:
        result[key] += 1
    return result


def plan(counts, control_total, data_total, units):
    share = {
        "control": allocate(control_total, {unit: counts[unit]["control"] for unit in units}),
        "data": allocate(data_total, {unit: counts[unit]["data"] for unit in units}),
    }

    # Give every unit one line, taken from the unit with the largest share
    for unit in units:
        if share["control"][unit] + share["data"][unit] > 0:
            continue
        kind = "control" if counts[unit]["control"] >= counts[unit]["data"] else "data"
        if counts[unit][kind] == 0:
            continue
        donors = [other for other in units if share[kind][other] > 1]
        if not donors:
            continue
        donor = max(donors, key=lambda other: (share[kind][other], other))
        share[kind][donor] -= 1
        share[kind][unit] += 1
    return share


def escape(text):
    return text.replace("\\", "\\\\").replace("\t", "\\t")


def read_table(path):
    rows = []
    with open(path) as table:
        header = table.readline().rstrip("\n").split("\t")
        if header != COLUMNS:
            sys.exit(f"draw: {path} has an unexpected header")
        for line in table:
            if line.strip():
                rows.append(dict(zip(COLUMNS, line.rstrip("\n").split("\t"))))
    return rows


def test_exists(test):
    return bool(test) and (ROOT / "dv" / "unit" / test / "tb.f").is_file()


def main():
    parser = argparse.ArgumentParser(description="Draw mutant lines and write the mutant table.")
    parser.add_argument("--table", default="dv/mutants/table.tsv", help="table to write or extend")
    parser.add_argument("--append", action="store_true", help="add rows to an existing table")
    parser.add_argument("--control", type=int, default=15, help="control lines to draw")
    parser.add_argument("--data", type=int, default=15, help="data lines to draw")
    parser.add_argument("--seed", default="perugia-gnn-mutants", help="text the random source is made from")
    parser.add_argument("--pending", default="", help="comma-separated units to mark pending")
    parser.add_argument("--skip-reset", action="store_true", help="leave out the reset values of registers")
    parser.add_argument("--candidates", help="also write every candidate line to this file")
    args = parser.parse_args()

    table = Path(args.table)
    if not table.is_absolute():
        table = ROOT / table
    existing = []
    if table.exists():
        if not args.append:
            sys.exit(f"draw: {table} exists; rows are only ever added, with --append")
        existing = read_table(table)
    elif args.append:
        sys.exit(f"draw: {table} does not exist")

    # Scan the units
    files = unit_files()
    candidates = {}
    tests = {}
    units = []
    for relative, unit, test in files:
        if unit not in units:
            units.append(unit)
        for entry in scan_file(ROOT / relative, args.skip_reset):
            entry["file"] = relative
            entry["test"] = test
            candidates.setdefault((unit, entry["kind"]), []).append(entry)
        tests.setdefault(unit, set()).add(test)
    print(f"draw: {len(files)} files in {len(units)} units")

    # Leave out lines already in the table
    taken = {(row["file"], row["old"]) for row in existing} | {(row["file"], row["line"]) for row in existing}
    for key, entries in candidates.items():
        candidates[key] = [entry for entry in entries
                           if (entry["file"], escape(entry["old"])) not in taken
                           and (entry["file"], str(entry["line"])) not in taken]

    counts = {unit: {kind: len(candidates.get((unit, kind), [])) for kind in ("control", "data")} for unit in units}
    for unit in units:
        print(f"draw: {unit:8} {counts[unit]['control']:5} control {counts[unit]['data']:5} data candidates")

    if args.candidates:
        with open(args.candidates, "w") as listing:
            for (unit, kind), entries in sorted(candidates.items()):
                for entry in entries:
                    operators = ",".join(sorted(entry["sites"]))
                    listing.write(f"{unit}\t{kind}\t{entry['file']}:{entry['line']}\t{operators}\t{entry['old']}\n")

    share = plan(counts, args.control, args.data, units)
    next_number = 1 + max((int(row["id"].lstrip("M")) for row in existing), default=0)
    first_id = f"M{next_number:02d}"
    pending = {unit for unit in args.pending.split(",") if unit}

    rows = []
    with tempfile.TemporaryDirectory() as scratch:
        # Draw the lines
        for unit in units:
            for kind in ("control", "data"):
                entries = candidates.get((unit, kind), [])
                index = {f"{entry['file']}:{entry['line']}": entry for entry in entries}
                label = f"{args.seed}/{first_id}/{unit}/{kind}"
                for key in shuf(sorted(index), share[kind][unit], label, scratch):
                    rows.append((unit, kind, index[key]))
        rows.sort(key=lambda row: (units.index(row[0]), row[2]["file"], row[2]["line"]))

        # Pick each fault
        output = []
        for number, (unit, kind, entry) in enumerate(rows, start=next_number):
            identifier = f"M{number:02d}"
            order = shuf(OPERATORS, len(OPERATORS), f"{args.seed}/{identifier}/operators", scratch)
            operator = next(name for name in order if name in entry["sites"])
            sites = entry["sites"][operator]
            choice = shuf([str(position) for position in range(len(sites))], 1,
                          f"{args.seed}/{identifier}/site", scratch)
            new_text = sites[int(choice[0])][2]
            test = entry["test"]
            joined = unit not in pending and all(test_exists(name) for name in tests[unit])
            output.append([identifier, unit, entry["file"], str(entry["line"]), kind, operator,
                           escape(entry["old"]), escape(new_text), test or "-",
                           "joined" if joined else "pending", NOTE])
            print(f"draw: {identifier} {unit} {kind} {entry['file']}:{entry['line']} {operator}")

    # Write the table
    table.parent.mkdir(parents=True, exist_ok=True)
    with open(table, "a" if existing else "w") as stream:
        if not existing:
            stream.write("\t".join(COLUMNS) + "\n")
        for row in output:
            stream.write("\t".join(row) + "\n")
    control = sum(1 for row in output if row[4] == "control")
    print(f"draw: {len(output)} rows added to {table} ({control} control, {len(output) - control} data)")


if __name__ == "__main__":
    main()
