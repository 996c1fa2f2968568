#!/usr/bin/env python3
"""Draw mutant lines from the unit RTL with shuf and write the mutant table.

The first draw writes 30 rows. The table is committed before any run, and a later
draw only appends rows (--add), so earlier rows keep their ids and text.
"""
import argparse
import csv
import hashlib
import re
import subprocess
import sys
import tempfile
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]
TABLE = ROOT / "dv/mutants/table.csv"
COLUMNS = ["id", "file", "line", "class", "operator", "old", "new", "test"]

SEED = "glenrock-ctc-mutants"
FIRST_DRAW = 30

# UNITS AND THE TEST THAT SHOULD CATCH EACH

# Of a parametrized test one point runs, the payload build where it has one, to keep the run short.
SISO = "dv/units/test_siso_window.py::test_siso_window[8]"
ACS = "dv/units/test_acs.py::test_acs"
SETUP = "dv/units/test_job_setup.py::test_job_setup[w8]"
DMA_WRITE = "dv/units/test_dma_wr.py::test_dma_wr"
DMA_READ = "dv/top/test_gw_small.py::test_gw_small"
UNIT_TESTS = {
    "gr_bmu": SISO,
    "gr_bwd_proc": SISO,
    "gr_fwd_proc": SISO,
    "gr_dm_mem": SISO,
    "gr_llr": SISO,
    "gr_swin_buf": SISO,
    "gr_bnd_store": SISO,
    "gr_siso_seq": SISO,
    "gr_siso_ctrl": SISO,
    "gr_siso_window": SISO,
    "gr_acs_r2x2": ACS,
    "gr_tb_unit": ACS,
    "gr_acs_array": ACS,
    "gr_tb_pair": ACS,
    "gr_job_setup": SETUP,
    "gr_setup_legality": SETUP,
    "gr_setup_ilv": SETUP,
    "gr_setup_crc": SETUP,
    "gr_seq_divider": SETUP,
    "gr_seq_mulmod": SETUP,
    "gr_seq_gcd": SETUP,
    "gr_crc_power": SETUP,
    "gr_bo_add": SETUP,
    "gr_bo_convert": SETUP,
    "gr_ilv_agen": "dv/units/test_ilv_agen.py::test_ilv_agen[w8]",
    "gr_ext_xbar": "dv/units/test_ext_mem.py::test_ext_mem",
    "gr_ext_mem": "dv/units/test_ext_mem.py::test_ext_mem",
    "gr_dec_mem": "dv/units/test_ext_mem.py::test_ext_mem",
    "gr_iter_ctrl": "dv/units/test_iter_ctrl.py::test_iter_ctrl",
    "gr_crc_combine": "dv/units/test_iter_ctrl.py::test_iter_ctrl",
    "gr_apb_regs": "dv/units/test_apb_regs.py::test_apb_regs",
    "gr_ctx_queue": "dv/units/test_apb_regs.py::test_apb_regs",
    "gr_depuncture": "dv/units/test_depuncture.py::test_depuncture[4]",
    "gr_input_mem": "dv/units/test_depuncture.py::test_depuncture[4]",
    "gr_out_stage": "dv/units/test_out_stage.py::test_out_stage",
    "gr_crc": "dv/units/test_out_stage.py::test_out_stage",
    "gr_encoder": "dv/units/test_encoder.py::test_encoder",
    "gr_enc_core": "dv/units/test_encoder.py::test_encoder",
    "gr_fifo": "dv/units/test_fifo.py::test_fifo",
    "gr_rr_arb": "dv/units/test_rr_arb.py::test_rr_arb",
    "gr_dma_wr": DMA_WRITE,
    "gr_dma_status": DMA_WRITE,
    "gr_dma_wr_port": DMA_WRITE,
    "gr_dma": DMA_READ,
    "gr_dma_desc": DMA_READ,
    "gr_dma_rd": DMA_READ,
    "gr_dma_rd_port": DMA_READ,
}

# The demodulator has its own table, seed and ids, drawn over rtl/demod.
DEMOD_TABLE = ROOT / "dv/demod/mutants/table.csv"
DEMOD_SEED = "glenrock-demod-mutants"
DEMOD_TOP = "dv/demod/top/test_dmd_plans.py::test_dmd_plans_small[random_all]"
DEMOD_UNIT_TESTS = {
    "gr_dmd_regs": DEMOD_TOP,
    "gr_dmd_plan": DEMOD_TOP,
    "gr_dmd_plan_queue": DEMOD_TOP,
    "gr_dmd_plan_time": DEMOD_TOP,
    "gr_dmd_plan_push": DEMOD_TOP,
    "gr_dmd_plan_req": DEMOD_TOP,
    "gr_dmd_plan_status": DEMOD_TOP,
    "gr_dmd_plan_track": DEMOD_TOP,
    "gr_dmd_mf": DEMOD_TOP,
    "gr_dmd_buf": DEMOD_TOP,
    "gr_dmd_demap": DEMOD_TOP,
    "gr_dmd_demap_llr": DEMOD_TOP,
    "gr_dmd_acq": "dv/demod/units/test_acq.py",
    "gr_dmd_acq_corr": "dv/demod/units/test_acq.py",
    "gr_dmd_acq_peak": "dv/demod/units/test_acq.py",
    "gr_dmd_acq_frac": "dv/demod/units/test_acq.py",
    "gr_dmd_acq_amp": "dv/demod/units/test_acq.py",
    "gr_dmd_acq_est": "dv/demod/units/test_acq.py",
    "gr_dmd_acq_noise": "dv/demod/units/test_acq.py",
    "gr_dmd_cordic": "dv/demod/units/test_acq.py",
    "gr_dmd_track": "dv/demod/units/test_track.py",
    "gr_dmd_track_carrier": "dv/demod/units/test_track.py",
    "gr_dmd_track_interp": "dv/demod/units/test_track.py",
    "gr_dmd_track_nco": "dv/demod/units/test_track.py",
    "gr_dmd_track_sched": "dv/demod/units/test_track.py",
    "gr_dmd_track_timing": "dv/demod/units/test_track.py",
}

# The LDPC decoder has its own table, seed and ids, drawn over rtl/ldpc.
LDPC_TABLE = ROOT / "dv/ldpc/mutants/table.csv"
LDPC_SEED = "glenrock-ldpc-mutants"
LDPC_JOBS = "dv/ldpc/top/test_ldpc_jobs.py::test_ldpc_jobs[random_codes]"
LDPC_STREAM = "dv/ldpc/top/test_ldpc_stream.py::test_ldpc_stream[random_traffic]"
LDPC_UNIT_TESTS = {
    "gr_ldpc_regs": "dv/ldpc/top/test_ldpc_code.py::test_ldpc_code[registers]",
    "gr_ldpc_code": "dv/ldpc/top/test_ldpc_code.py::test_ldpc_code[code_rules]",
    "gr_ldpc_front": LDPC_STREAM,
    "gr_ldpc_gearbox": LDPC_STREAM,
    "gr_ldpc_out": "dv/ldpc/top/test_ldpc_jobs.py::test_ldpc_jobs[output_backpressure]",
    "gr_ldpc_sched": LDPC_JOBS,
    "gr_ldpc_frame": LDPC_JOBS,
    "gr_ldpc_core": LDPC_JOBS,
    "gr_ldpc_mem": LDPC_JOBS,
    "gr_ldpc_cnu": "dv/ldpc/units/test_cnu.py::test_cnu_lanes8",
    "gr_ldpc_qsn": "dv/ldpc/units/test_qsn.py::test_qsn_lanes13",
}

# CLASSIFICATION RULE

# A line is control when it belongs to the condition of an if or case, is a case label,
# assigns a boolean expression (a comparison, &&, || or ! at the top level), or assigns a
# signal (the function, for a return) whose name has one of these words, split at
# underscores with trailing digits and the _q, _d, _i or _o suffix removed. Every other
# logic line is datapath, and a statement over several lines keeps the class of its first.
CONTROL_WORDS = {
    "state", "count", "counter", "cnt", "ptr", "pointer", "index", "idx", "valid", "ready",
    "ack", "gnt", "grant", "req", "request", "busy", "done", "start", "stall", "pending",
    "credit", "credits", "level", "full", "empty", "left", "first", "last", "issue", "pop",
    "push", "abort", "clear", "run", "accept", "en", "enable", "phase", "iter", "stop",
    "idle", "wait", "occupancy", "reserved", "written", "sel", "select", "active", "flush",
    "hold", "step", "we", "re", "pos", "seq", "have", "ok", "release",
}
# Payload fields named like handshakes are still data.
DATA_SUFFIXES = ("data", "word", "addr", "couple", "value", "values", "crc", "rsp")

# OPERATORS

# Each operator rewrites the first place on the line where it applies, or returns None.
OPERATORS = [
    "eq_ne",          # == and != swapped
    "relational",     # < and <=, > and >= swapped
    "logic_and_or",   # && and || swapped
    "bit_and_or",     # & and | swapped
    "add_sub",        # binary + and - swapped
    "invert_if",      # if (c) to if (!(c))
    "const_off_one",  # a numeric constant plus one
    "bit_flip",       # 1'b0 and 1'b1, '0 and '1 swapped
    "drop_term",      # one term of a sum or XOR removed
    "drop_not",       # a unary ! or ~ removed
    "shift_dir",      # << and >> swapped
]

TOKEN_RE = re.compile(
    r"""
    (?P<string>"(?:\\.|[^"\\])*")
  | (?P<sized>\d[\d_]*\s*'[sS]?[bBoOdDhH]\s*[0-9a-fA-FxXzZ?_]+)
  | (?P<unbased>'[01xXzZ](?![\w']))
  | (?P<number>\d[\d_]*(?:\.\d+)?)
  | (?P<ident>[A-Za-z_$][\w$]*(?:::[A-Za-z_][\w$]*)*)
  | (?P<op><<<|>>>|===|!==|\|->|\|=>|<<=|>>=|<<|>>|<=|>=|==|!=|&&|\|\||->|\+\+|--|\+:|-:|\*\*
        |~&|~\||~\^|\^~|'\{|'\(|[-+*/%&|^~!<>=?:;,.()\[\]{}@#'])
    """,
    re.VERBOSE,
)


class Token:
    def __init__(self, kind, text, start, end, square, paren):
        self.kind = kind
        self.text = text
        self.start = start
        self.end = end
        self.square = square  # inside [ ]
        self.paren = paren  # inside ( )


def tokenize(code):
    tokens = []
    square = 0
    paren = 0
    position = 0
    while position < len(code):
        if code[position].isspace():
            position += 1
            continue
        match = TOKEN_RE.match(code, position)
        if not match:
            raise ValueError(f"cannot tokenize at {code[position:]!r}")
        kind = match.lastgroup
        text = match.group()
        if text == "]":
            square -= 1
        if text == ")":
            paren -= 1
        tokens.append(Token(kind, text, match.start(), match.end(), square, paren))
        if text == "[":
            square += 1
        if text in ("(", "'("):
            paren += 1
        position = match.end()
    return tokens


def splice(code, token, text):
    return code[: token.start] + text + code[token.end :]


def is_operand_end(token):
    return token.kind in ("ident", "number", "sized", "unbased") or token.text in (")", "]", "}")


def nba_index(tokens, line):
    """Index of the non-blocking assignment token of the line, or None."""
    if line.continuation or line.starts_assign:
        return None
    for index, token in enumerate(tokens):
        if token.text == "<=" and token.paren == 0 and token.square == 0:
            return index
        if token.text == "=":
            return None
    return None


def binary_tokens(tokens, texts, line):
    nba = nba_index(tokens, line)
    for index, token in enumerate(tokens):
        if token.text not in texts or index == nba:
            continue
        if index > 0 and is_operand_end(tokens[index - 1]):
            yield index, token


def operand_end(tokens, index):
    """Index just past the primary expression starting at tokens[index], or None."""
    if index >= len(tokens):
        return None
    while tokens[index].text in ("!", "~", "-"):
        index += 1
        if index >= len(tokens):
            return None
    token = tokens[index]
    if token.text in ("(", "{", "'{", "'("):
        index = skip_group(tokens, index)
    elif token.kind in ("ident", "number", "sized", "unbased"):
        index += 1
        if token.kind in ("ident", "number") and index < len(tokens) and tokens[index].text in ("'(", "("):
            index = skip_group(tokens, index)
    else:
        return None
    if index is None:
        return None
    while index < len(tokens) and tokens[index].text in ("[", "."):
        if tokens[index].text == "[":
            index = skip_group(tokens, index)
            if index is None:
                return None
        else:
            index += 2
    return index


def skip_group(tokens, index):
    opening = tokens[index].text
    closing = {"(": ")", "'(": ")", "{": "}", "'{": "}", "[": "]"}[opening]
    depth = 0
    for position in range(index, len(tokens)):
        text = tokens[position].text
        if text in ("(", "'(", "{", "'{", "["):
            if {"(": ")", "'(": ")", "{": "}", "'{": "}", "[": "]"}[text] == closing:
                depth += 1
        elif text == closing:
            depth -= 1
            if depth == 0:
                return position + 1
    return None


def op_eq_ne(code, tokens, line):
    for token in tokens:
        if token.text in ("==", "!="):
            return splice(code, token, "!=" if token.text == "==" else "==")
    return None


def op_relational(code, tokens, line):
    swap = {"<": "<=", "<=": "<", ">": ">=", ">=": ">"}
    for _, token in binary_tokens(tokens, swap, line):
        return splice(code, token, swap[token.text])
    return None


def op_logic_and_or(code, tokens, line):
    for token in tokens:
        if token.text in ("&&", "||"):
            return splice(code, token, "||" if token.text == "&&" else "&&")
    return None


def op_bit_and_or(code, tokens, line):
    for token in tokens:
        if token.text in ("&", "|"):
            return splice(code, token, "|" if token.text == "&" else "&")
    return None


def op_add_sub(code, tokens, line):
    for _, token in binary_tokens(tokens, ("+", "-"), line):
        if token.square == 0:
            return splice(code, token, "-" if token.text == "+" else "+")
    return None


def op_invert_if(code, tokens, line):
    for index, token in enumerate(tokens[:-1]):
        if token.text == "if" and tokens[index + 1].text == "(":
            close = skip_group(tokens, index + 1)
            if close is None:
                return None
            first = tokens[index + 2]
            last = tokens[close - 1]
            condition = code[first.start : last.start]
            return code[: first.start] + f"!({condition})" + code[last.start :]
    return None


def op_const_off_one(code, tokens, line):
    for index, token in enumerate(tokens):
        if token.square or (index + 1 < len(tokens) and tokens[index + 1].text == "'("):
            continue
        if index > 0 and tokens[index - 1].text in ("#", "'"):
            continue
        if token.kind == "number" and "." not in token.text:
            return splice(code, token, str(int(token.text.replace("_", "")) + 1))
        if token.kind == "sized":
            match = re.fullmatch(r"(\d[\d_]*)\s*'([sS]?)([bBoOdDhH])\s*([0-9a-fA-F_]+)", token.text)
            if not match:
                continue
            width = int(match.group(1).replace("_", ""))
            if width < 2:
                continue
            base = {"b": 2, "o": 8, "d": 10, "h": 16}[match.group(3).lower()]
            value = (int(match.group(4).replace("_", ""), base) + 1) % (1 << width)
            digits = {2: f"{value:0{width}b}", 8: f"{value:o}", 10: f"{value:d}", 16: f"{value:X}"}[base]
            return splice(code, token, f"{width}'{match.group(2)}{match.group(3)}{digits}")
    return None


def op_bit_flip(code, tokens, line):
    flip = {"1'b0": "1'b1", "1'b1": "1'b0", "'0": "'1", "'1": "'0"}
    for token in tokens:
        if token.text in flip:
            return splice(code, token, flip[token.text])
    return None


def op_drop_term(code, tokens, line):
    for index, token in binary_tokens(tokens, ("+", "^"), line):
        if token.square:
            continue
        end = operand_end(tokens, index + 1)
        if end is None:
            continue
        if end < len(tokens) and tokens[end].text in ("*", "/", "%", "**", "'(", "("):
            continue
        rest = code[tokens[end].start :] if end < len(tokens) else ""
        joint = "" if not rest or rest[0] in ";,)]}" else " "
        return code[: token.start].rstrip() + joint + rest
    return None


def op_drop_not(code, tokens, line):
    for index, token in enumerate(tokens):
        if token.text in ("!", "~") and (index == 0 or not is_operand_end(tokens[index - 1])):
            return code[: token.start] + code[token.end :]
    return None


def op_shift_dir(code, tokens, line):
    for token in tokens:
        if token.text in ("<<", ">>"):
            return splice(code, token, ">>" if token.text == "<<" else "<<")
    return None


APPLY = {name: globals()["op_" + name] for name in OPERATORS}

# CANDIDATE LINES

DECL_KEYWORDS = {
    "logic", "wire", "reg", "bit", "int", "integer", "byte", "shortint", "longint",
    "localparam", "parameter", "typedef", "genvar", "input", "output", "inout", "import",
    "automatic", "var", "const",
}
STRUCTURE_WORDS = {
    "always_ff", "always_comb", "always_latch", "always", "initial", "final", "generate",
    "endgenerate", "endcase", "endmodule", "endpackage", "endtask", "task", "begin",
}
STATEMENT_WORDS = {"assign", "return", "if", "else", "end", "case", "unique", "priority"}
SKIP_WORDS = {"assert", "assume", "cover", "property", "sequence", "$error", "$fatal",
              "$display", "$info", "$warning"}
DECL_RE = re.compile(r"^[A-Za-z_][\w:]*(\s*\[[^\]]*\])*\s+[A-Za-z_]\w*\s*(\[[^\]]*\]\s*)*[;,=]")
CASE_ITEM_RE = re.compile(r"^[\w'{}, :.]+?\s*:\s*(?!:)(begin\b|.*;)")


class Line:
    def __init__(self, file, number, code, continuation, starts_assign, target, kind):
        self.file = file
        self.number = number
        self.code = code
        self.continuation = continuation
        self.starts_assign = starts_assign
        self.target = target
        self.kind = kind


def strip_comment(text):
    in_string = False
    for index, char in enumerate(text):
        if char == '"':
            in_string = not in_string
        if not in_string and text.startswith("//", index):
            return text[:index]
    return text


def assigned_target(code):
    """Name assigned by a statement, without indices and fields."""
    code = re.sub(r"^(end\s+)?(else\s+)?", "", code)
    code = re.sub(r"^if\s*\(.*?\)\s*", "", code) if code.startswith("if") else code
    code = re.sub(r"^assign\s+", "", code)
    match = re.match(r"^([A-Za-z_]\w*)[\w\[\]\.:+\-' ]*?\s*(<=|=)(?!=)", code)
    return match.group(1) if match else None


def is_control_name(name):
    words = [re.sub(r"\d+$", "", word) for word in name.lower().split("_")]
    if words and words[-1] in ("q", "d", "i", "o", "n", "r"):
        words = words[:-1]
    if not words or words[-1] in DATA_SUFFIXES:
        return False
    return any(word in CONTROL_WORDS for word in words)


def candidate_lines(path):
    """Logic lines of one RTL file: assignments, conditions, case items and returns.

    Left out are comments, declarations, port and parameter lists, typedef bodies,
    instance connections, generate headers, for headers, assertions and everything
    between `ifndef SYNTHESIS and its `endif.
    """
    rel = str(path.relative_to(ROOT))
    lines = []
    in_block_comment = False
    skip_stack = []
    in_header = False
    in_typedef = False
    in_decl = False
    in_instance = False
    statement = None  # (target, class) of the logic statement still open
    function_name = None
    reset_depth = 0  # begin-end depth inside an asynchronous reset branch

    for number, raw in enumerate(path.read_text().splitlines(), start=1):
        text = raw
        if in_block_comment:
            if "*/" not in text:
                continue
            text = text.split("*/", 1)[1]
            in_block_comment = False
        if "/*" in text:
            text = text.split("/*", 1)[0]
            in_block_comment = True
        code = strip_comment(text).strip()

        # preprocessor
        if code.startswith("`"):
            directive = code.split()[0]
            if directive in ("`ifdef", "`ifndef"):
                skip_stack.append(code.startswith("`ifndef SYNTHESIS"))
            elif directive == "`else" and skip_stack:
                skip_stack[-1] = False
            elif directive == "`endif" and skip_stack:
                skip_stack.pop()
            continue
        if any(skip_stack) or not code:
            continue

        words = re.findall(r"[$\w]+", code)
        first = words[0] if words else ""

        # reset branch of a flop
        if reset_depth:
            for word in words:
                reset_depth += (word == "begin") - (word == "end")
                if reset_depth == 0:
                    break
            if reset_depth or code == "end":
                continue
            code = code[code.index("end") + 3 :].strip()
            words = words[1:]
            first = words[0] if words else ""
            if not code:
                continue
        if re.match(r"^if\s*\(\s*!\s*rst_ni\s*\)", code):
            reset_depth = 1 if code.endswith("begin") else 0
            continue

        # module header, typedefs, declarations and instances
        if first in ("module", "package") or in_header:
            in_header = not (code.startswith(");") or (first == "package" and code.endswith(";")))
            continue
        if in_typedef:
            in_typedef = not re.match(r"^}\s*\w+\s*;", code)
            continue
        if first == "typedef":
            in_typedef = code.endswith("{")
            continue
        if in_decl:
            in_decl = not code.endswith(";")
            continue
        if first == "function":
            match = re.search(r"(\w+)\s*\(", code)
            function_name = match.group(1) if match else None
            in_decl = not code.endswith(";")
            continue
        if first == "endfunction":
            function_name = None
            continue
        if in_instance:
            in_instance = not code.endswith(");")
            continue
        if re.match(r"^\w+\s*#\s*\(", code) or re.match(r"^\w+\s+u_\w+\s*\(", code):
            in_instance = not code.endswith(");")
            continue
        if statement is None and first in STRUCTURE_WORDS:
            continue
        if statement is None and (first in DECL_KEYWORDS
                                  or (first not in STATEMENT_WORDS and DECL_RE.match(code))):
            in_decl = not code.endswith(";")
            continue
        if any(word in SKIP_WORDS for word in words):
            statement = None if code.endswith(";") else statement
            continue
        if first == "for" or re.search(r"begin\s*:\s*g_", code):
            continue

        # logic statement or its continuation
        continuation = statement is not None
        condition = False
        if continuation:
            target, kind = statement
        else:
            body = re.sub(r"^(end\s+)?(else\s*)?", "", code)
            condition = bool(re.match(r"^(if|unique\s+case|priority\s+case|case)\b", body))
            label = bool(CASE_ITEM_RE.match(body)) and not condition
            if label:
                body = body.split(":", 1)[1].strip()
            target = function_name if first == "return" else assigned_target(body)
            if not (condition or target or label or first == "return"):
                continue
            kind = statement_class(body, target, condition or (label and not target))

        ended = (code.endswith(";") or re.search(r"\bbegin(\s*:\s*\w+)?$", code)
                 or re.match(r"^(unique\s+|priority\s+)?case\b", body if not continuation else ""))
        if condition and re.match(r"^(end\s+)?(else\s+)?if\s*\(", code):
            tokens = tokenize(code)
            opening = next(index for index, token in enumerate(tokens) if token.text == "(")
            close = skip_group(tokens, opening)
            if close is None:
                ended = False  # condition goes on over the next lines
            elif close == len(tokens):
                ended = True  # its statement starts on the next line
        statement = None if ended else (target, kind)
        lines.append(Line(rel, number, code, continuation, first == "assign", target, kind))
    return lines


def statement_class(body, target, condition):
    if condition or (target and is_control_name(target)):
        return "control"
    tokens = tokenize(body)
    assignment = next((index for index, token in enumerate(tokens)
                       if token.text in ("=", "<=") and token.paren == 0 and token.square == 0), None)
    if assignment is None:
        return "datapath"
    rhs = [token for token in tokens[assignment + 1 :] if token.paren == 0 and token.square == 0]
    if "?" in (token.text for token in rhs):
        return "datapath"
    if tokens[assignment + 1 :] and tokens[assignment + 1].text == "!":
        return "control"
    if any(token.text in ("&&", "||", "==", "!=", "<", "<=", ">", ">=") for token in rhs):
        return "control"
    return "datapath"


def applicable(line):
    tokens = tokenize(line.code)
    return [name for name in OPERATORS if APPLY[name](line.code, tokens, line) is not None]


# DRAW

def random_source(seed, folder):
    """Fixed byte stream for shuf --random-source: SHA-256 in counter mode over the seed."""
    path = folder / f"random_{hashlib.sha256(seed.encode()).hexdigest()[:16]}.bin"
    with path.open("wb") as stream:
        for counter in range(1 << 15):
            stream.write(hashlib.sha256(f"{seed}/{counter}".encode()).digest())
    return path


def shuf(items, count, seed, folder):
    source = random_source(seed, folder)
    result = subprocess.run(
        ["shuf", f"--random-source={source}", *(["-n", str(count)] if count else [])],
        input="".join(f"{item}\n" for item in items),
        capture_output=True, text=True, check=True,
    )
    return result.stdout.splitlines()


def mutate(line, seed, folder):
    order = shuf(OPERATORS, 0, f"{seed}/{line.file}:{line.number}", folder)
    tokens = tokenize(line.code)
    for name in order:
        new = APPLY[name](line.code, tokens, line)
        if new is not None and new != line.code:
            return name, new
    raise AssertionError(f"{line.file}:{line.number} has no applicable operator")


def collect(units):
    pools = {"control": [], "datapath": []}
    for unit in sorted(units):
        folder = ROOT / "rtl"
        if unit.startswith("gr_dmd_"):
            folder = folder / "demod"
        elif unit.startswith("gr_ldpc_"):
            folder = folder / "ldpc"
        for line in candidate_lines(folder / f"{unit}.sv"):
            if applicable(line):
                pools[line.kind].append(line)
    return pools


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--add", type=int, default=0, help="append this many rows to the table")
    parser.add_argument("--units", help="comma-separated units to draw from (default: all)")
    parser.add_argument("--list", action="store_true", help="print the candidate lines and stop")
    parser.add_argument("--block", choices=("decoder", "demodulator", "ldpc"), default="decoder",
                        help="the block whose table is drawn")
    args = parser.parse_args()

    global TABLE, SEED, UNIT_TESTS
    prefix = "M"
    if args.block == "demodulator":
        TABLE, SEED, UNIT_TESTS, prefix = DEMOD_TABLE, DEMOD_SEED, DEMOD_UNIT_TESTS, "DM"
    elif args.block == "ldpc":
        TABLE, SEED, UNIT_TESTS, prefix = LDPC_TABLE, LDPC_SEED, LDPC_UNIT_TESTS, "LM"
    units = sorted(UNIT_TESTS)
    if args.units:
        units = [unit.strip() for unit in args.units.split(",") if unit.strip()]
        unknown = [unit for unit in units if unit not in UNIT_TESTS]
        if unknown:
            parser.error(f"no test for {', '.join(unknown)}; units are named in UNIT_TESTS")
    pools = collect(units)
    if args.list:
        for kind, pool in pools.items():
            for line in pool:
                print(f"{kind}\t{line.file}:{line.number}\t{line.code}")
        print(f"control {len(pools['control'])}, datapath {len(pools['datapath'])}", file=sys.stderr)
        return 0

    rows = []
    if TABLE.exists():
        with TABLE.open(newline="") as stream:
            rows = list(csv.DictReader(stream))
        if not args.add:
            print(f"{TABLE.relative_to(ROOT)} exists; a later draw only adds rows (--add N)")
            return 1
    count = args.add or FIRST_DRAW
    taken = {(row["file"], int(row["line"])) for row in rows}
    seed = SEED if not rows else f"{SEED}/{len(rows)}"

    with tempfile.TemporaryDirectory() as folder:
        folder = Path(folder)
        drawn = []
        for kind in ("control", "datapath"):
            share = count // 2 + (count % 2 if kind == "control" else 0)
            if not share:
                continue
            pool = {f"{line.file}:{line.number}": line for line in pools[kind]
                    if (line.file, line.number) not in taken}
            keys = shuf(sorted(pool, key=lambda key: (key.split(":")[0], int(key.split(":")[1]))),
                        share, f"{seed}/{kind}", folder)
            if len(keys) != share:
                raise SystemExit(f"only {len(keys)} {kind} lines to draw from")
            drawn += [(kind, pool[key]) for key in keys]

        next_id = 1 + max((int(row["id"][len(prefix):]) for row in rows), default=0)
        for kind, line in drawn:
            operator, new = mutate(line, seed, folder)
            unit = Path(line.file).stem
            rows.append({
                "id": f"{prefix}{next_id:02d}", "file": line.file, "line": line.number, "class": kind,
                "operator": operator, "old": line.code, "new": new, "test": UNIT_TESTS[unit],
            })
            next_id += 1

    with TABLE.open("w", newline="") as stream:
        writer = csv.DictWriter(stream, fieldnames=COLUMNS, lineterminator="\n")
        writer.writeheader()
        writer.writerows(rows)
    print(f"{TABLE.relative_to(ROOT)}: {len(rows)} rows")
    return 0


if __name__ == "__main__":
    sys.exit(main())
