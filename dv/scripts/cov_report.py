#!/usr/bin/env python3
"""RTL line and branch coverage, test-plan cover points and corner-case cover properties of the
merged coverage data of one make test (make coverage; doc/testplan.rst, "Coverage").

Usage: cov_report.py <merged.dat> <runs.txt> <exclusions.txt> <repository root>
runs.txt: one line per passing run merged: "<test> <seed> <data file>".

Definitions (the figures of doc/testplan.rst):
- a point is one counter of Verilator's --coverage-line in a file under rtl/, identified by
  its file, line, column, type and kind, merged over every instance of its module in every
  run (a point is hit when its count is above 0 in any instance of any run);
- line: every point of type "line" (kind block: a statement block; case: one case item;
  elsif: the first arm of an if whose else is an if; if and else: the arms of an if inside
  such a chain);
- branch: every arm of every if, case and ?: that Verilator counts: points of type "branch"
  (kinds if and else, the else also where the source has none; cond_then and cond_else of a
  ?:) and the arms among the line points (kinds case, elsif, if and else), which are counted
  in both figures.
Points in an include file of rtl/include count for the unit of the module that includes it
(the module named by the point's page); elsewhere the instances of every parameter set of a
module count as one.
Fails (exit 1) on an unparsed line, a point kind not named above, a missing data file, a unit
of rtl/ without points, an exclusion that matches no point or whose source text differs, or a
figure below the target.
"""
import collections
import fnmatch
import glob
import os
import re
import sys

LINE_TARGET = 90.0
BRANCH_TARGET = 90.0
LINE_KINDS = ("block", "case", "elsif", "if", "else")
BRANCH_KINDS = ("if", "else", "cond_then", "cond_else")
ARM_LINE_KINDS = ("case", "elsif", "if", "else")
EXCL_KINDS = ("tech-model", "unreachable-param")

# Test-plan cover points of the covergroups (group.point, bins or "all", test-plan row).
CG_TARGETS = [
    ("cg_frame.cp_size", "runt min64 s65_127 s128_255 s256_511 s512_1023 s1024_1518 "
     "s1519_2047 s2048_4095 s4096_9216", "main paths 64..9216 octets; RX errors runt"),
    ("cg_frame.cp_class", "all", "main paths: all classes"),
    ("cg_frame.cp_filter", "all", "RX filter"),
    ("cg_frame.cp_vlan", "all", "RX filter: VLAN"),
    ("cg_frame.cp_err", "all", "RX errors; TX errors (abort)"),
    ("cg_frame.x_speed_dir", "all", "10G and 25G main paths, both directions"),
    ("cg_rx_class.cp_match", "all", "RX filter: unicast hit/miss, hash hit/miss, broadcast, "
     "promiscuous"),
    ("cg_rx_class.cp_tag", "all", "RX filter: VLAN 0x8100, 0x88A8"),
    ("cg_rx_class.cp_pcp", "all", "RX filter: PCP map"),
    ("cg_rx_clock.x_speed_ppm", "all", "RX clock offset +-100 ppm at 25G and 10G"),
    ("cg_rx_os.cp_regime", "all", "RX clock offset: ordered sets during deletion and insertion"),
    ("cg_ptp.x_msg_tag", "all", "frame sets: PTP, untagged and tagged"),
    ("cg_tx_mode.x_mode_outcome", "all", "TX errors: abort and oversize, store-and-forward "
     "and cut-through"),
    ("cg_tx_smd.cp_smd", "all", "sensor TX: SFD and SMD-S0..3"),
    ("cg_tx_prio.cp_hi", "all", "priority: every class overtakes a waiting lower class"),
    ("cg_tx_prio.cp_lo", "all", "priority: every class is overtaken by a higher class"),
    ("cg_tx_bp.cp_class", "all", "TX back-pressure per class"),
    ("cg_rx_tail.cp_class", "all", "RX back-pressure: tail drop per class"),
    ("cg_rx_link.cp_when", "in_frame", "RX errors: lock loss mid-frame"),
    ("cg_reset.x_kind_traffic", "all", "reset: soft and each external reset, under traffic"),
    ("cg_reg.x_acc_op", "all", "register map: every access type, read and write"),
    ("cg_reg.cp_err", "all", "register map: PSLVERR causes"),
]
# Corner-case cover properties of dv/coverage/vg_cov_corner.sv (label, requirement).
CORNER = [
    ("c_exp_rest_short_afs0", "express frame, rest of the preemptable frame under 64 octets, "
     "ADD_FRAG_SIZE 0"),
    ("c_exp_rest_short_afs1", "the same, ADD_FRAG_SIZE 1"),
    ("c_exp_rest_short_afs2", "the same, ADD_FRAG_SIZE 2"),
    ("c_exp_rest_short_afs3", "the same, ADD_FRAG_SIZE 3"),
    ("c_gate_close_in_frag", "gate of the class on the line closing during a preemptable "
     "mPacket"),
    ("c_gcl_switch_in_frag", "list switch at ConfigChangeTime during a preemptable mPacket"),
    ("c_link_disc_exp_on_line", "rest of a preemptable frame discarded after a link failure "
     "while an express mPacket is on the line"),
    ("c_os_in_deletion", "ordered sets arriving while idle deletion is on (PMA clock faster)"),
    ("c_os_deleted", "a repeated sequence ordered set deleted"),
    ("c_os_at_insertion", "idle word inserted next to an ordered set (PMA clock slower)"),
    ("c_lock_loss_in_frag", "block lock lost inside a fragment of an open reassembly"),
    ("c_hi_ber_in_frag", "hi_ber inside a fragment of an open reassembly"),
    ("c_q_drain_pause", "quiesce drain racing a received PAUSE/PFC"),
    ("c_q_req_tx_mid_frame", "quiesce request with a TX frame in flight"),
    ("c_q_req_rx_mid_frame", "quiesce request with an RX frame in flight"),
    ("c_q_drain_sof_wake", "quiesce drain racing an RX start-of-frame wake"),
    ("c_q_drain_wake_wr", "quiesce drain racing a PWR_WAKE write"),
]
CORNER_PAGE = "v_user/vg_cov_corner"

passed = 0
failed = 0


def check(ok, what):
    global passed, failed
    print(("PASS " if ok else "FAIL ") + what)
    if ok:
        passed += 1
    else:
        failed += 1


def parse_dat(path, on_point):
    """Calls on_point(fields, count) for every point; returns the unparsed lines."""
    bad = []
    with open(path, encoding="latin-1") as f:
        for raw in f:
            raw = raw.rstrip("\n")
            if raw.startswith("# SystemC::Coverage"):
                continue
            m = re.match(r"^C '(.*)' (\d+)$", raw)
            if not m:
                bad.append(raw[:120])
                continue
            kv = {}
            for item in m.group(1).split("\x01"):
                if item:
                    k, sep, v = item.partition("\x02")
                    if not sep:
                        bad.append(raw[:120])
                        break
                    kv[k] = v
            else:
                on_point(kv, int(m.group(2)))
    return bad


def procedural(folder):
    """True if a .v file of the folder (comments removed) has an always, initial or ?: ."""
    for f in glob.glob(os.path.join(folder, "**", "*.v"), recursive=True):
        txt = open(f, encoding="latin-1").read()
        txt = re.sub(r"/\*.*?\*/", " ", txt, flags=re.S)
        txt = re.sub(r"//[^\n]*", " ", txt)
        if re.search(r"\b(always|always_ff|always_comb|initial)\b|\?", txt):
            return True
    return False


KNOWN_HOLES = "dv/coverage/known_holes.txt"


def read_known_holes(path):
    """Corner-case cover properties that no test reaches yet: label -> reason. A line that is
    not '<label> | <reason>' with a label of CORNER fails."""
    known = {}
    labels = {c[0] for c in CORNER}
    if not os.path.isfile(path):
        check(False, "known holes: %s missing" % path)
        return known
    with open(path, encoding="utf-8") as f:
        for n, raw in enumerate(f, 1):
            line = raw.strip()
            if not line or line.startswith("#"):
                continue
            parts = [x.strip() for x in line.split("|")]
            if len(parts) != 2 or parts[0] not in labels or not parts[1]:
                check(False, "known holes line %d: unparsed '%s'" % (n, line))
                continue
            known[parts[0]] = parts[1]
    return known


def read_exclusions(path):
    """Lines: file <glob> | <kind> | <reason>  or  point <file>:<line> <text> | <kind> | <reason>"""
    excl = []
    for n, raw in enumerate(open(path), 1):
        s = raw.strip()
        if not s or s.startswith("#"):
            continue
        parts = [p.strip() for p in s.split("|")]
        if len(parts) != 3 or not parts[2]:
            check(False, "exclusions line %d: not '<what> | <kind> | <reason>'" % n)
            continue
        what, kind, reason = parts
        if kind not in EXCL_KINDS:
            check(False, "exclusions line %d: kind %s is not one of %s" % (n, kind, EXCL_KINDS))
            continue
        m = re.match(r"^file (\S+)$", what)
        if m:
            excl.append({"n": n, "glob": m.group(1), "line": None, "text": None, "kind": kind,
                         "reason": reason, "hits": 0})
            continue
        m = re.match(r"^point (\S+):(\d+) (.+)$", what)
        if m:
            excl.append({"n": n, "glob": m.group(1), "line": int(m.group(2)),
                         "text": m.group(3), "kind": kind, "reason": reason, "hits": 0})
            continue
        check(False, "exclusions line %d: unparsed '%s'" % (n, what))
    return excl


def main():
    merged, runs_path, excl_path, root = sys.argv[1:5]
    runs = [ln.split() for ln in open(runs_path) if ln.strip()]
    for r in runs:
        if len(r) != 3 or not (os.path.isfile(r[2]) and os.path.getsize(r[2]) > 0):
            check(False, "data file of run %s: missing or empty" % " ".join(r))
    excl = read_exclusions(excl_path)

    # Merged data: RTL points by source point, covergroup bins, user points by label.
    src = collections.defaultdict(int)  # (file, line, col, type, kind) -> max count
    bins = collections.OrderedDict()
    users = collections.defaultdict(int)
    unknown = collections.Counter()

    def on_point(kv, n):
        t = kv.get("t")
        if t == "covergroup":
            if kv.get("bin_type") in ("ignore", "illegal"):
                return
            grp = kv.get("page", "").split("/")[-1].replace("__vlAnonCG_", "")
            hier = kv.get("h", "").split(".")
            if len(hier) < 3 or "bin" not in kv:
                unknown["covergroup point without group.point.bin"] += 1
                return
            key = "%s.%s" % (grp, hier[1])
            bins.setdefault(key, collections.OrderedDict())
            bins[key][kv["bin"]] = bins[key].get(kv["bin"], 0) + n
        elif t == "user":
            if kv.get("page") == CORNER_PAGE:
                users[kv.get("o", "")] += n
        elif t in ("line", "branch"):
            f = kv.get("f", "")
            if not f.startswith("rtl/"):
                return
            o = kv.get("o", "")
            if (t == "line" and o not in LINE_KINDS) or (t == "branch" and o not in BRANCH_KINDS):
                unknown["%s point of kind '%s'" % (t, o)] += 1
                return
            # Include files: the (unparameterized) name of the including module.
            mod = ""
            if f.startswith("rtl/include/"):
                mod = kv.get("page", "").split("/")[-1].split("__")[0]
            key = (f, int(kv.get("l", "0")), kv.get("n", ""), t, o, mod)
            src[key] = max(src[key], n)
        else:
            unknown["point of type '%s'" % t] += 1

    if not os.path.isfile(merged):
        check(False, "merged data file %s missing" % merged)
        return
    bad = parse_dat(merged, on_point)
    for b in bad[:10]:
        print("UNPARSED " + b)
    for what, n in unknown.items():
        print("UNPARSED %d: %s" % (n, what))
    check(not bad and not unknown, "parse %s: %d unparsed lines, %d points of unknown kind"
          % (merged, len(bad), sum(unknown.values())))

    # Exclusions.
    src_text = {}

    def line_text(f, n):
        if f not in src_text:
            try:
                src_text[f] = open(os.path.join(root, f), encoding="latin-1").read().split("\n")
            except OSError:
                src_text[f] = []
        lines = src_text[f]
        return lines[n - 1] if 0 < n <= len(lines) else None

    excluded = set()
    for e in excl:
        if e["line"] is not None:
            txt = line_text(e["glob"], e["line"])
            if txt is None or e["text"] not in txt:
                check(False, "exclusion line %d: %s:%d does not read '%s'"
                      % (e["n"], e["glob"], e["line"], e["text"]))
                continue
        for key in src:
            if fnmatch.fnmatch(key[0], e["glob"]) and (e["line"] is None or key[1] == e["line"]):
                excluded.add(key)
                e["hits"] += 1
        if e["hits"] == 0:
            check(False, "exclusion line %d: %s matches no point" % (e["n"], e["glob"]))
    print("\nExclusions (dv/coverage/exclusions.txt)")
    for e in excl:
        where = e["glob"] + ("" if e["line"] is None else ":%d" % e["line"])
        print("  %-44s %5d points  %s: %s" % (where, e["hits"], e["kind"], e["reason"]))

    # Figures per unit (rtl/<unit>/) and in total.
    units = collections.OrderedDict()
    for d in sorted(glob.glob(os.path.join(root, "rtl", "*", ""))):
        u = os.path.basename(os.path.dirname(d))
        if glob.glob(os.path.join(d, "**", "*.v"), recursive=True):
            units[u] = {"line": [0, 0], "branch": [0, 0]}
    # One module per file, named after it: the unit of each module.
    mod_unit = {}
    for f in glob.glob(os.path.join(root, "rtl", "*", "**", "*.v"), recursive=True):
        rel = os.path.relpath(f, root)
        mod_unit[os.path.splitext(os.path.basename(f))[0]] = rel.split(os.sep)[1]
    stray = collections.Counter()
    for key, n in src.items():
        if key in excluded:
            continue
        f, _, _, t, o, mod = key
        u = f.split("/")[1]
        if f.startswith("rtl/include/"):
            u = mod_unit.get(mod, "include")
        if u not in units:
            stray[f] += 1
            continue
        figs = ["line"] if t == "line" else ["branch"]
        if t == "line" and o in ARM_LINE_KINDS:
            figs.append("branch")
        for fig in figs:
            units[u][fig][0] += 1
            units[u][fig][1] += 1 if n > 0 else 0
    for f in stray:
        check(False, "points in %s, which is in no unit folder of rtl/" % f)
    print("\nRTL coverage by unit (points hit / points; excluded points left out)")
    tot = {"line": [0, 0], "branch": [0, 0]}
    for u, fg in units.items():
        lt, lh = fg["line"]
        bt, bh = fg["branch"]
        print("  %-8s lines %6d/%-6d %5.1f %%   branches %6d/%-6d %5.1f %%"
              % (u, lh, lt, 100.0 * lh / max(lt, 1), bh, bt, 100.0 * bh / max(bt, 1)))
        if lt == 0 and not procedural(os.path.join(root, "rtl", u)):
            print("  %-8s no procedural block or ?: in its files (structural only): no points"
                  % u)
        else:
            check(lt > 0, "unit %s: line points in the data" % u)
        for fig in ("line", "branch"):
            tot[fig][0] += fg[fig][0]
            tot[fig][1] += fg[fig][1]
    for fig, target in (("line", LINE_TARGET), ("branch", BRANCH_TARGET)):
        t, h = tot[fig]
        pct = 100.0 * h / t if t else 0.0
        print("METRIC coverage_%s_pct %.2f" % (fig, pct))
        check(t > 0 and pct >= target, "RTL %s coverage %.2f %% (%d/%d), target %.0f %%"
              % (fig, pct, h, t, target))

    # Covergroup cover points of the test plan.
    print("\nTest-plan cover points (covergroups; every listed bin hit)")
    for key, req, row in CG_TARGETS:
        if key not in bins:
            check(False, "cover %s: not in the data (%s)" % (key, row))
            continue
        want = list(bins[key]) if req == "all" else req.split()
        missing = [b for b in want if b not in bins[key]]
        unhit = [b for b in want if b in bins[key] and bins[key][b] == 0]
        msg = "cover %s %d/%d (%s)" % (key, len(want) - len(missing) - len(unhit), len(want),
                                       row)
        if missing:
            msg += " bins not in the data: " + " ".join(missing)
        if unhit:
            msg += " unhit: " + " ".join(unhit)
        check(not missing and not unhit, msg)

    # Corner-case cover properties: hits in the merged data, and the tests whose data hit each.
    by_test = collections.defaultdict(set)
    for r in runs:
        if len(r) != 3 or not os.path.isfile(r[2]):
            continue
        with open(r[2], encoding="latin-1") as f:
            for raw in f:
                if CORNER_PAGE not in raw:
                    continue
                m = re.search(r"\x01o\x02([^\x01']*)", raw)
                c = re.search(r"' (\d+)$", raw.rstrip("\n"))
                if m and c and int(c.group(1)) > 0:
                    by_test[m.group(1)].add(r[0])
    print("\nCorner-case cover properties (dv/coverage/vg_cov_corner.sv)")
    known = read_known_holes(os.path.join(root, KNOWN_HOLES))
    for label, what in CORNER:
        n = users.get(label)
        tests = sorted(by_test.get(label, ()))
        shown = " ".join(tests[:8]) + (" and %d more" % (len(tests) - 8) if len(tests) > 8 else "")
        if n is None:
            check(False, "corner %s: not in the data (%s)" % (label, what))
        elif n == 0 and label in known:
            # Listed like a known-issue test: printed, counted neither as passed nor as failed.
            print("KNOWN corner %s 0 hits (%s) [known hole: %s]" % (label, what, known[label]))
        else:
            note = " [listed in %s: hit now, remove the entry]" % KNOWN_HOLES if label in known \
                else ""
            check(n > 0, "corner %s %d hits (%s)%s%s" % (label, n, what,
                                                        ", by " + shown if tests else "", note))
    print("%d passed, %d failed" % (passed, failed))
    sys.exit(1 if failed else 0)


if __name__ == "__main__":
    main()
