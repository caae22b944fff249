#!/usr/bin/env python3
"""List the logic lines of the units' RTL, each as control or datapath, for the mutant draw.

Usage: lines.py control|datapath, run from the repository root. Prints one line per logic line,
"<file>:<line number>: <text>", in file and line order; the mutant table's header draws from
this list with shuf.

Files: rtl/<unit>/*.sv of every unit folder, rtl/top/*.sv and rtl/common/*.sv, without rtl/pkg
and without the technology wrappers (esk_ram_sp, esk_clk_gate, esk_sync, esk_rst_sync) and the
protocol checker esk_axi_handshake_chk, which holds assertions only.

A logic line is an assignment (a continuous assign, a blocking or non-blocking assignment), a
condition (if, else if, case, a case item's label) or a continuation line of one. Not logic:
comments, blank lines, the module header and ports, declarations (also with an initializer),
instance port connections, generate conditions and loops (begin : gen_...), loop headers,
begin/end lines, the parameter checks of initial blocks, the reset condition (if (!rst_ni)) and
everything between `ifndef SYNTHESIS and its `endif (the assertions and their checker state), and
the lint tie-offs of unused bits (unused_* = ...).

Control: a condition line; an assignment to a one-bit signal (declared without a packed range,
or one bit of a one-dimensional vector selected by a single index), to an enumerated state
(type *_e) or to a signal or struct field whose own name (the last field of a struct target) has
a flag word (FLAG_WORDS below) as one of its '_' parts.
Datapath: every other assignment (multi-bit vectors, structs and their fields, counts,
identities, addresses, data).
"""

import glob
import os
import re
import sys

WRAPPERS = {"esk_ram_sp.sv", "esk_clk_gate.sv", "esk_sync.sv", "esk_rst_sync.sv",
            "esk_axi_handshake_chk.sv"}
FLAG_WORDS = {"valid", "vld", "ready", "rdy", "req", "ack", "gnt", "grant", "busy", "pend",
              "en", "enable", "sel", "idle", "done", "full", "empty", "hit", "fire", "kill",
              "cancel", "stall", "hold", "last", "state", "st"}
DECL_RE = re.compile(r"^(input|output|inout|logic|wire|reg|bit|int|integer|localparam|parameter|"
                     r"typedef|genvar|automatic|function|endfunction|return|task|endtask)\b")
TYPE_DECL_RE = re.compile(r"^(\w+::)?\w+_[te]\s+(\[[^\]]*\]\s*)*\w+(\s*\[[^\]]*\])*\s*"
                          r"(=|;|,)")
COND_RE = re.compile(r"^(end\s+)?(else\s+)?(unique0?\s+|priority\s+)?(if|case[zx]?)\s*\(")
ITEM_RE = re.compile(r"^[^?=;]*[^:\s]\s*:\s*(begin\b|[^\s:].*;)")
LABEL_RE = re.compile(r"^(end\s+)?(else\s+)?begin\s*:\s*\w+$|^(end|endcase|else|begin|"
                      r"default\s*:\s*begin|end\s+else(\s+begin)?)\b[\w\s:]*$")
ASSIGN_RE = re.compile(r"^(assign\s+)?([\w.\[\]:+\-*' ]+?|\{[^}]*\})\s*(<=|=)(?!=)")


def strip_comment(line):
    line = re.sub(r"/\*.*?\*/", "", line)
    return line.split("//", 1)[0].rstrip()


def widths(text):
    """Map each declared name to 'bit', 'vec' (one packed dimension), 'wide', 'enum' or
    'type'."""
    out = {}
    for m in re.finditer(r"\b(?:logic|wire|reg|bit)\b\s*(?:signed\s+)?((?:\[[^\]]*\]\s*)*)"
                         r"([\w\s,\[\]:\-+*$()']*?);", text):
        dims = m.group(1).count("[")
        kind = "bit" if dims == 0 else ("vec" if dims == 1 else "wide")
        for name in re.findall(r"(?:^|,)\s*(\w+)", re.sub(r"\[[^\]]*\]", "", m.group(2))):
            out.setdefault(name, kind)
    for m in re.finditer(r"^\s*(?:input|output|inout)\s+(?:var\s+)?(?:(logic|wire|bit)\s*)?"
                         r"(?:(?:\w+::)?(\w+)\s+)?((?:\[[^\]]*\]\s*)*)(\w+)\s*(?:\[[^\]]*\]\s*)*"
                         r"[,)]?\s*$", text, re.M):
        dims = m.group(3).count("[")
        if m.group(2) and not m.group(1):
            kind = "enum" if m.group(2).endswith("_e") else "type"
        else:
            kind = "bit" if dims == 0 else ("vec" if dims == 1 else "wide")
        out.setdefault(m.group(4), kind)
    for m in re.finditer(r"\b(\w+)_([te])\s+(?:\[[^\]]*\]\s*)*(\w+)", text):
        out.setdefault(m.group(3), "enum" if m.group(2) == "e" else "type")
    return out


def is_control(target, kinds):
    base = re.match(r"\w+", target).group(0)
    name = re.sub(r"\[[^\]]*\]", "", target).split(".")[-1]
    if set(name.split("_")) & FLAG_WORDS:
        return True
    if "." in target.split("[")[0]:
        return False  # a struct field without a flag word
    kind = kinds.get(base)
    if kind in ("bit", "enum"):
        return True
    if kind == "vec":
        sel = re.findall(r"\[([^\]]*)\]", target)
        return len(sel) == 1 and ":" not in sel[0]
    return False


def logic_lines(path):
    with open(path, encoding="utf-8") as f:
        raw = f.read().splitlines()
    kinds = widths("\n".join(strip_comment(x) for x in raw))
    out = []
    in_header = in_nosynth = False
    ifdef_depth = 0
    initial_depth = 0
    cont = None  # class of the statement that the next line continues, or None
    cont_parens = 0
    skip_decl = False
    for num, full in enumerate(raw, 1):
        line = strip_comment(full).strip()
        if not line:
            continue
        if line.startswith("`ifndef SYNTHESIS"):
            in_nosynth, ifdef_depth = True, 1
            continue
        if in_nosynth:
            if line.startswith("`if"):
                ifdef_depth += 1
            elif line.startswith("`endif"):
                ifdef_depth -= 1
                in_nosynth = ifdef_depth > 0
            continue
        if line.startswith("module "):
            in_header = True
        if in_header:
            in_header = not line.endswith(");")
            continue
        if initial_depth or line.startswith("initial"):
            initial_depth += len(re.findall(r"\bbegin\b", line))
            initial_depth -= len(re.findall(r"\bend\b", line))
            continue
        if cont is not None:
            out.append((num, full.strip(), cont))
            cont_parens += line.count("(") - line.count(")")
            if line.endswith(";") or (cont_parens <= 0 and re.search(r"\bbegin$|\)$", line)):
                cont = None
            continue
        if line.startswith(("`", ".", "for ", "for(", "end", "default:")) and \
                not COND_RE.match(line):
            continue
        if skip_decl:
            skip_decl = not line.endswith(";")
            continue
        if DECL_RE.match(line) or TYPE_DECL_RE.match(line):
            skip_decl = not line.endswith(";")  # a declaration over several lines
            continue
        if LABEL_RE.match(line):
            continue
        if re.search(r"begin\s*:\s*gen_", line) or re.match(r"^(end\s+)?(else\s+)?if\s*\(\s*!\s*"
                                                             r"rst_ni\s*\)", line):
            continue
        if re.match(r"^\w+\s+#?\(", line) or re.match(r"^\w+(\s*#\(.*\))?\s+i_\w+", line):
            continue  # an instance
        cls = None
        rest = line
        m = COND_RE.match(line)
        if m:
            cls = "control"
            parens = line.count("(") - line.count(")")
            done = line.endswith(";") or (parens <= 0 and re.search(r"\bbegin$|\)$|;$", line)) \
                or parens <= 0
            if not done:
                cont, cont_parens = cls, parens
            out.append((num, full.strip(), cls))
            continue
        flat = re.sub(r"\[[^\]]*\]", "[]", line)  # a part select's colon is no label
        m = ITEM_RE.match(flat)
        if m and not ASSIGN_RE.match(flat.split(":", 1)[0] + " "):
            out.append((num, full.strip(), "control"))
            continue
        m = ASSIGN_RE.match(rest)
        if m:
            target = m.group(2).strip()
            if re.match(r"(\w+\.)*unused", target):
                skip_decl = not line.endswith(";")  # a tie-off of unused bits for lint
                continue
            cls = "control" if target.startswith("{") or is_control(target, kinds) \
                else "datapath"
            if target.startswith("{"):
                cls = "datapath"
            out.append((num, full.strip(), cls))
            if not line.endswith(";"):
                cont, cont_parens = cls, line.count("(") - line.count(")")
            continue
    return out


def main():
    if len(sys.argv) != 2 or sys.argv[1] not in ("control", "datapath"):
        sys.exit("usage: lines.py control|datapath")
    files = sorted(f for d in sorted(glob.glob("rtl/*/")) if os.path.basename(d[:-1]) != "pkg"
                   for f in glob.glob(os.path.join(d, "*.sv"))
                   if os.path.basename(f) not in WRAPPERS)
    if not files:
        sys.exit("lines.py: no rtl/*/*.sv file: run it from the repository root")
    for path in files:
        for num, text, cls in logic_lines(path):
            if cls == sys.argv[1]:
                print(f"{path}:{num}: {text}")


if __name__ == "__main__":
    main()
