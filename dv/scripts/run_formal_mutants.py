#!/usr/bin/env python3
"""Deliberate test bugs (mutants) for the formal proofs of dv/formal, to show that each proof
can fail.

Each mutant edits one RTL file in a copy of rtl/ and dv/formal/ under
<build>/formal_mutants/<name>/ (never the product) and runs the named sby tasks there. A task
is run twice: as make formal runs it (mode prove), and as a bounded check from reset
(mode bmc, smtbmc yices, BMC_DEPTH steps, written into a copy of the .sby). A FAIL of either
(a counterexample trace) kills the mutant; UNKNOWN (an induction that did not close with no
basecase trace found first), ERROR or a time-out is reported as it is and is not a kill.
A mutant whose old text is not found exactly once is reported as NOT APPLIED.

Outside CI. Usage: python3 dv/scripts/run_formal_mutants.py [--build DIR] [NAME ..]
(no name: every mutant). Prints one line per mutant and task: status and failed properties.
"""
import os
import re
import shutil
import subprocess
import sys

# name: (description, file, old text, new text, [(sby file, task[, read_slang options]), ..])
MUTANTS = {
    "grant_no_pause": (
        "eligibility without the pause mask",
        "rtl/tsel/vg_tsel.v",
        "assign elig = txq_q_nonempty & ~rxm_pause & tsel_gate_open & tsel_credit_ok;",
        "assign elig = txq_q_nonempty & tsel_gate_open & tsel_credit_ok;",
        [("vg_tsel_grant.sby", "nc8"), ("vg_tsel_grant.sby", "nc8", "-G PORT_ONLY=1")]),
    "grant_no_gb": (
        "gate open from the gate state alone (guard band ignored)",
        "rtl/tsel/vg_tsel.v",
        "wire [NC-1:0] tsel_gate_open = gates_now & gb_ok;",
        "wire [NC-1:0] tsel_gate_open = gates_now;",
        [("vg_tsel_grant.sby", "nc8"), ("vg_tsel_grant.sby", "nc8", "-G PORT_ONLY=1")]),
    "grant_no_credit": (
        "eligibility without the credit sign",
        "rtl/tsel/vg_tsel.v",
        "assign elig = txq_q_nonempty & ~rxm_pause & tsel_gate_open & tsel_credit_ok;",
        "assign elig = txq_q_nonempty & ~rxm_pause & tsel_gate_open;",
        [("vg_tsel_grant.sby", "nc8"), ("vg_tsel_grant.sby", "nc8", "-G PORT_ONLY=1")]),
    "grant_no_inflight": (
        "preemptable set without the in-flight mask",
        "rtl/tsel/vg_tsel.v",
        "wire    [NC-1:0] elig_pre = elig & tsel_pmac_map & ~inflight & ~xhold_pre;",
        "wire    [NC-1:0] elig_pre = elig & tsel_pmac_map & ~xhold_pre;",
        [("vg_tsel_grant.sby", "nc8"), ("vg_tsel_grant.sby", "nc8", "-G PORT_ONLY=1")]),
    "grant_no_xhold": (
        "express set without the classes held by the preemptable context",
        "rtl/tsel/vg_tsel.v",
        "wire    [NC-1:0] elig_exp = elig & ~tsel_pmac_map & ~inflight & ~xhold_exp;",
        "wire    [NC-1:0] elig_exp = elig & ~tsel_pmac_map & ~inflight;",
        [("vg_tsel_grant.sby", "nc8"), ("vg_tsel_grant.sby", "nc8", "-G PORT_ONLY=1")]),
    "grant_low_first": (
        "express encoder picks the lowest eligible class",
        "rtl/tsel/vg_tsel.v",
        "      higher_exp[c_hi] = |(elig_exp >> (c_hi + 1));",
        "      higher_exp[c_hi] = |(elig_exp & ((1 << c_hi) - 1));",
        [("vg_tsel_grant.sby", "nc8"), ("vg_tsel_grant.sby", "nc8", "-G PORT_ONLY=1")]),
    "grant_busy": (
        "express grant while its context is busy",
        "rtl/tsel/vg_tsel.v",
        "wire grant_exp_d = pwr_tx_en && !pwr_q_stop_tx && !txq_exp_busy && !exp_grant_q &&",
        "wire grant_exp_d = pwr_tx_en && !pwr_q_stop_tx && !exp_grant_q &&",
        [("vg_tsel_grant.sby", "nc8"), ("vg_tsel_grant.sby", "nc8", "-G PORT_ONLY=1")]),
    "ctxq_pop_late": (
        "context FIFO clears a record without advancing its read pointer",
        "rtl/tsel/vg_tsel_ctxq.v",
        "        rd_q      <= rd_q + 1'b1;",
        "        rd_q      <= rd_q;",
        [("vg_tsel_grant.sby", "nc8"), ("vg_tsel_grant.sby", "nc8", "-G PORT_ONLY=1"),
         ("vg_tsel_grant.sby", "nc8", "-G PORT_ONLY=1 -G LEMMAS=0")]),
    "flist_keep_spare": (
        "spare stays valid after the writer takes it (a page given twice)",
        "rtl/txq/vg_txq_flist.v",
        "assign spare_v_next = (spare_v_q && !spare_take) || pop_bump || pop_list;",
        "assign spare_v_next = spare_v_q || pop_bump || pop_list;",
        [("vg_txq_flist.sby", "np4"), ("vg_txq_flist.sby", "np8")]),
    "flist_one_stale": (
        "a return with the pop of the list's only page keeps the stale head",
        "rtl/txq/vg_txq_flist.v",
        "end else if (ret_go && (list_empty || (pop_list && list_one))) begin",
        "end else if (ret_go && list_empty) begin",
        [("vg_txq_flist.sby", "np4"), ("vg_txq_flist.sby", "np4", "-G LEMMAS=0")]),
    "flist_chain_n": (
        "a chain return counts one page less",
        "rtl/txq/vg_txq_flist.v",
        "      ret_n     = chain_n;",
        "      ret_n     = chain_n - 1'b1;",
        [("vg_txq_flist.sby", "np4"), ("vg_txq_flist.sby", "np4", "-G LEMMAS=0")]),
    "flist_no_tail": (
        "the tail is not moved by a return",
        "rtl/txq/vg_txq_flist.v",
        "assign tail_next    = ret_go ? ret_last : tail_q;",
        "assign tail_next    = ret_go ? ret_first : tail_q;",
        [("vg_txq_flist.sby", "np4"), ("vg_txq_flist.sby", "np4", "-G LEMMAS=0")]),
    "flist_link_prio": (
        "a return is taken in the cycle of a writer's link (table write lost)",
        "rtl/txq/vg_txq_flist.v",
        "assign ret_allow  = !link_req;",
        "assign ret_allow  = 1'b1;",
        [("vg_txq_flist.sby", "np4"), ("vg_txq_flist.sby", "np8")]),
    "flist_count": (
        "free count without the spare",
        "rtl/txq/vg_txq_flist.v",
        "assign free_next    = (NP_W - bump_q) + lcnt_q + {{PW{1'b0}}, spare_v_q};",
        "assign free_next    = (NP_W - bump_q) + lcnt_q;",
        [("vg_txq_flist.sby", "np4"), ("vg_txq_flist.sby", "np4", "-G LEMMAS=0")]),
    "cbs_no_freeze": (
        "shaper credit not frozen while the gate is closed (idleSlope accrues)",
        "rtl/tsel/vg_tsel_cbs.v",
        "        end else if (!gate_c) begin\n          credit_d = credit_q;\n",
        "        end else if (1'b0) begin\n          credit_d = credit_q;\n",
        [("vg_tsel_cbs.sby", "cbs1"), ("vg_tsel_cbs.sby", "cbs4")]),
    "cbs_no_hi_clamp": (
        "no clamp at hiCredit while the class waits",
        "rtl/tsel/vg_tsel_cbs.v",
        "credit_d = (cr_s > $signed(up_lim_q)) ? hi_q : (credit_q + idle);",
        "credit_d = credit_q + idle;",
        [("vg_tsel_cbs.sby", "cbs1"), ("vg_tsel_cbs.sby", "cbs4")]),
    "cbs_no_lo_clamp": (
        "no clamp at -loCredit on a word charge",
        "rtl/tsel/vg_tsel_cbs.v",
        "credit_d = (cr_s < $signed(dn_lim_q)) ? lo_neg_q : (credit_q - send);",
        "credit_d = credit_q - send;",
        [("vg_tsel_cbs.sby", "cbs1"), ("vg_tsel_cbs.sby", "cbs4")]),
    "cbs_keep_positive": (
        "a positive credit is kept when nothing waits (not reset to zero)",
        "rtl/tsel/vg_tsel_cbs.v",
        "        end else begin\n          credit_d = {CRW{1'b0}};\n        end\n      end\n",
        "        end else begin\n          credit_d = credit_q;\n        end\n      end\n",
        [("vg_tsel_cbs.sby", "cbs1"), ("vg_tsel_cbs.sby", "cbs4")]),
    "cbs_recover_over": (
        "a negative credit recovers past zero when nothing waits",
        "rtl/tsel/vg_tsel_cbs.v",
        "credit_d = (cr_s > $signed(zero_lim_q)) ? {CRW{1'b0}} : (credit_q + idle);",
        "credit_d = credit_q + idle;",
        [("vg_tsel_cbs.sby", "cbs1"), ("vg_tsel_cbs.sby", "cbs4")]),
    "cbs_fc_charged": (
        "the framer's MAC control frames are charged as class traffic",
        "rtl/tsel/vg_tsel_cbs.v",
        "wire          sop_trf = !mm_fc && (mm_smd != VG_SMD_V) && (mm_smd != VG_SMD_R);",
        "wire          sop_trf = (mm_smd != VG_SMD_V) && (mm_smd != VG_SMD_R);",
        [("vg_tsel_cbs.sby", "cbs1"), ("vg_tsel_cbs.sby", "cbs4"),
         ("vg_tsel_cbs.sby", "cbs1", "-G LEMMAS=0")]),
    "cbs_ok_inverted_sign": (
        "credit_ok blocks a zero credit as well as a negative one",
        "rtl/tsel/vg_tsel_cbs.v",
        "(en && ({29'd0, cls} == gc) && credit_q[CRW-1]);",
        "(en && ({29'd0, cls} == gc) && (credit_q[CRW-1] || credit_q == {CRW{1'b0}}));",
        [("vg_tsel_cbs.sby", "cbs1"), ("vg_tsel_cbs.sby", "cbs4")]),
}


BMC_DEPTH = 16


def opt_copy(cwd, sby, opts, tag):
    """Writes <sby>_<tag>.sby beside it with opts added to every read_slang line."""
    text = open(os.path.join(cwd, sby)).read()
    text = text.replace("read_slang ", "read_slang " + opts + " ")
    name = sby[:-4] + "_" + tag + ".sby"
    with open(os.path.join(cwd, name), "w") as f:
        f.write(text)
    return name


def bmc_copy(cwd, sby):
    """Writes <sby>_bmc.sby beside it: mode bmc, depth BMC_DEPTH, engine smtbmc yices."""
    out = []
    sect = ""
    for line in open(os.path.join(cwd, sby)).read().splitlines():
        if line.startswith("["):
            sect = line
            out.append(line)
            if sect == "[options]":
                out += ["mode bmc", f"depth {BMC_DEPTH}"]
            if sect == "[engines]":
                out.append("smtbmc yices")
            continue
        if sect in ("[options]", "[engines]"):
            if sect == "[options]" and re.match(r"^(\w+: )?(mode|depth)\b", line):
                continue
            if sect == "[engines]":
                continue
        out.append(line)
    name = sby[:-4] + "_bmc.sby"
    with open(os.path.join(cwd, name), "w") as f:
        f.write("\n".join(out) + "\n")
    return name


def sby_run(cwd, prefix, sby, task):
    try:
        out = subprocess.run(["sby", "-f", "--prefix", prefix, sby, task], cwd=cwd,
                             capture_output=True, text=True, timeout=900).stdout
    except subprocess.TimeoutExpired:
        return "TIMEOUT"
    m = re.search(r"DONE \((\w+), rc=", out)
    status = m.group(1) if m else "NONE"
    # Labelled properties by name, unlabelled ones by their source line.
    names = set()
    for m in re.finditer(r"Assert failed in \S+: (\S+)(?: \((\S+)\))?", out):
        names.add(m.group(1))
    for m in re.finditer(r"failed assertion (\S+) at (\S+)", out):
        label = m.group(1).split(".")[-1]
        names.add(m.group(2) if label.startswith("check_") else label)
    lines = sorted(names)
    where = ", ".join(sorted(set(lines)))
    return status + (" at " + where if where else "")


def run(name, build):
    desc, path, old, new, tasks = MUTANTS[name]
    base = os.path.abspath(os.path.join(build, "formal_mutants", name))
    shutil.rmtree(base, ignore_errors=True)
    shutil.copytree("rtl", os.path.join(base, "rtl"))
    shutil.copytree("dv/formal", os.path.join(base, "dv", "formal"))
    target = os.path.join(base, path)
    with open(target) as f:
        text = f.read()
    if text.count(old) != 1:
        print(f"NOT APPLIED {name}: old text found {text.count(old)} times in {path}")
        return
    with open(target, "w") as f:
        f.write(text.replace(old, new))
    for entry in tasks:
        sby, task = entry[0], entry[1]
        cwd = os.path.join(base, "dv", "formal")
        label = sby
        if len(entry) > 2:
            sby = opt_copy(cwd, sby, entry[2], "opt")
            label = f"{entry[0]} ({entry[2]})"
        prove = sby_run(cwd, os.path.join(base, "work", sby[:-4]), sby, task)
        bmc = sby_run(cwd, os.path.join(base, "work", sby[:-4] + "_bmc"), bmc_copy(cwd, sby),
                      task)
        print(f"{name} {label}:{task}: prove {prove}; bmc {BMC_DEPTH} {bmc}")


def main():
    args = sys.argv[1:]
    build = "build"
    if args[:1] == ["--build"]:
        build = args[1]
        args = args[2:]
    names = args or list(MUTANTS)
    for n in names:
        if n not in MUTANTS:
            print(f"unknown mutant {n}; known: {' '.join(MUTANTS)}")
            return 2
    for n in names:
        run(n, build)
    return 0


if __name__ == "__main__":
    sys.exit(main())
