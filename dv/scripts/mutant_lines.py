#!/usr/bin/env python3
"""Candidate lines of the mutation campaign (dv/mutants/mutants.tsv) and the pick rule.

  mutant_lines.py list          every candidate logic line of rtl/**/*.v, one a line, as
                                <file>:<line>:<text> in file and line order
  mutant_lines.py pick C D      reads candidates (in drawing order) on standard input and
                                prints the first C control and D data lines that the pick rule
                                keeps, with their class, as <id> <class> <file>:<line>:<text>

Candidate logic line: a line of rtl/**/*.v (not rtl/common/tech, the macro simulation models)
that, with any // comment removed, is a continuous assignment (assign, or a wire/reg
declaration with an initialiser), a procedural assignment (<= or =), an if / else if condition
or a case selector or case item. Not candidates: comments, blank lines, declarations without
an initialiser, parameters and localparams, port lists and instance connections (.name(...)),
for-loop headers, the reset tests `if (!<name>rst<name>_n)`, elaboration checks (blocks named g_check*,
g_chk*) and lines of system tasks ($display, $error, ...).

Pick rule, applied in drawing order: a line is skipped when its text (stripped of leading and
trailing blanks) does not occur exactly once in its file (the run finds a mutant by its text)
or when it is the second candidate drawn from one line; otherwise it is taken while its class
still has room. Class: control when the line is a condition (if, else if, case selector, case
item) or the name it assigns matches CONTROL_RE below (states, handshakes, counters, pointers,
selects, enables); data otherwise.
"""
import os
import re
import sys

ROOT = os.path.normpath(os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", ".."))

CONTROL_RE = re.compile(
    r"(^|_)(st|state|fsm|nxt|next|cnt|count|ctr|ptr|idx|sel|en|ena|enable|valid|vld|ready|"
    r"rdy|req|ack|gnt|grant|busy|full|empty|hold|start|done|lock|go|pend|pending|take|push|"
    r"pop|wr|rd|we|re|ce|fire|tick|credit|level|lvl|gate|open|active|act|run|stall|sof|eof|"
    r"first|last|phase|mode|armed|wait|ok|err|abort|flush|drop)(_|[0-9]|$)", re.I)

DECL_RE = re.compile(r"^(input|output|inout|wire|reg|integer|genvar|localparam|parameter|"
                     r"real|time|signed|function|task|module|endmodule|generate|endgenerate|"
                     r"`)\b")
COND_RE = re.compile(r"^(end\s+)?(else\s+)?if\s*\(")
CASE_RE = re.compile(r"^(unique\s+)?case[zx]?\s*\(")
ITEM_RE = re.compile(r"^[A-Za-z0-9_'{}, \[\]:.]+?:\s*(begin\b|[A-Za-z_{].*;)")
ASSIGN_RE = re.compile(r"^assign\b")
DECL_INIT_RE = re.compile(r"^(wire|reg)\b[^;=]*[^<>=!]=[^=]")
PROC_RE = re.compile(r"^[A-Za-z_][A-Za-z0-9_]*(\s*\[[^=]*\])*\s*(<=|=)[^=]")


def strip_comment(line):
    return line.split("//", 1)[0].rstrip()


def rtl_files():
    out = []
    for d, subs, files in os.walk(os.path.join(ROOT, "rtl")):
        subs.sort()
        rel = os.path.relpath(d, ROOT)
        if rel.startswith(os.path.join("rtl", "common", "tech")):
            continue
        for f in sorted(files):
            if f.endswith(".v"):
                out.append(os.path.join(rel, f))
    return sorted(out)


def is_candidate(code, in_check):
    s = code.strip()
    if not s or in_check or "$" in s or s.startswith("."):
        return False
    if re.match(r"^(end\s+)?(else\s+)?if\s*\(\s*!\s*\w*rst\w*_n\s*\)", s):
        return False
    if s.startswith("for ") or s.startswith("for("):
        return False
    if COND_RE.match(s) or CASE_RE.match(s) or ASSIGN_RE.match(s):
        return True
    if DECL_INIT_RE.match(s):
        return True
    if DECL_RE.match(s):
        return False
    if PROC_RE.match(s):
        return True
    if ITEM_RE.match(s) and not s.startswith("default") or s.startswith("default:"):
        return True
    return False


def list_candidates():
    for rel in rtl_files():
        with open(os.path.join(ROOT, rel)) as fh:
            lines = fh.read().split("\n")
        depth = 0
        in_check = False
        for n, raw in enumerate(lines, 1):
            code = strip_comment(raw)
            if re.search(r"begin\s*:\s*g_(check|chk)", code):
                in_check = True
                depth = 0
            if is_candidate(code, in_check):
                print(f"{rel}:{n}:{code.strip()}")
            if in_check:
                depth += len(re.findall(r"\bbegin\b", code))
                depth -= len(re.findall(r"\bend\b", code))
                if depth <= 0:
                    in_check = False


def klass(text):
    s = text.strip()
    if COND_RE.match(s) or CASE_RE.match(s) or (ITEM_RE.match(s) and not PROC_RE.match(s)):
        return "control"
    m = re.match(r"^(assign\s+|(wire|reg)\b(\s+signed)?(\s*\[[^\]]*\])?\s+)?\{?\s*"
                 r"([A-Za-z_][A-Za-z0-9_]*)", s)
    name = m.group(5) if m else ""
    return "control" if CONTROL_RE.search(name) else "data"


def pick(n_ctl, n_dat):
    room = {"control": n_ctl, "data": n_dat}
    seen = set()
    texts = {}
    k = 0
    for line in sys.stdin:
        line = line.rstrip("\n")
        if not line:
            continue
        rel, num, text = line.split(":", 2)
        if (rel, num) in seen:
            continue
        seen.add((rel, num))
        if rel not in texts:
            with open(os.path.join(ROOT, rel)) as fh:
                texts[rel] = fh.read()
        c = klass(text)
        if texts[rel].count(text) != 1:
            print(f"skip not-unique {c} {line}")
            continue
        if room[c] == 0:
            print(f"skip full {c} {line}")
            continue
        room[c] -= 1
        k += 1
        print(f"M{k:02d} {c} {line}")
        if room["control"] == 0 and room["data"] == 0:
            break
    if room["control"] or room["data"]:
        print(f"SHORT: {room['control']} control and {room['data']} data lines still to draw")
        sys.exit(1)


if __name__ == "__main__":
    if len(sys.argv) >= 2 and sys.argv[1] == "list":
        list_candidates()
    elif len(sys.argv) == 4 and sys.argv[1] == "pick":
        pick(int(sys.argv[2]), int(sys.argv[3]))
    else:
        print(__doc__)
        sys.exit(2)
