#!/usr/bin/env python3
"""Layout stamp and results table test."""

import json
import os
import shutil
import subprocess
import sys
import tempfile

ROOT = os.path.abspath(os.path.join(os.path.dirname(__file__), ".."))
PLATFORM = "ihp-sg13g2"
LAYOUTS = (("rsc_ingress_pnr", []), ("rsc_htu", ["STEPS", "2"]))
SLACK = {("slow", "setup"): 5.0, ("slow", "hold"): 0.2, ("fast", "setup"): 8.0, ("fast", "hold"): 0.1}


def folder_name(top, params):
    return top + "".join(f"-{name}{value}" for name, value in zip(params[0::2], params[1::2]))


def write(path, text):
    os.makedirs(os.path.dirname(path), exist_ok=True)
    with open(path, "w") as handle:
        handle.write(text)


def fake_reports(work, top, slack=None):
    """Flow reports of a finished layout, as pnr_table.py reads them."""
    slack = {**SLACK, **(slack or {})}
    logs = os.path.join(work, "logs", PLATFORM, top, "base")
    reports = os.path.join(work, "reports", PLATFORM, top, "base")
    write(os.path.join(reports, "synth_stat.txt"), f"=== {top} ===\n\n   1234 1.5E+04 cells\n")
    write(os.path.join(logs, "6_report.json"), json.dumps({
        "finish__design__instance__count__macros": 0,
        "finish__design__instance__area": 15000.0,
        "finish__design__die__area": 40000.0,
        "finish__design__instance__utilization": 0.35}))
    write(os.path.join(logs, "5_2_route.json"), json.dumps({"detailedroute__route__drc_errors": 0}))
    checks = ""
    for (corner, check), value in slack.items():
        checks += (f"corner {corner} {check}\n{'max' if check == 'setup' else 'min'}_delay/{check} group clk\n\n"
                   "                            Required    Actual\nEndpoint       Delay     Delay     Slack\n"
                   f"{'-' * 40}\nu_reg/D        1.000     2.000     {value:.3f} "
                   f"({'MET' if value >= 0 else 'VIOLATED'})\n\n")
    write(os.path.join(reports, "6_final_checks.rpt"), checks + "signal nets 900\nunrouted nets 0\n")


class Tree:
    """Copy of the scripts, RTL and layout settings, so that the cases can change inputs."""

    def __init__(self, path):
        self.path = path
        for folder in ("rtl", "syn", "scripts"):
            shutil.copytree(os.path.join(ROOT, folder), os.path.join(path, folder),
                            ignore=shutil.ignore_patterns("__pycache__"))

    def run(self, *args, makeflags=""):
        # Run each script as make pnr would, with only the given command-line settings
        env = dict(os.environ, MAKEFLAGS=makeflags)
        result = subprocess.run([sys.executable, *args], cwd=self.path, env=env, capture_output=True, text=True)
        return result.returncode, result.stdout + result.stderr

    def work(self, top, params):
        return os.path.join(self.path, "build", "pnr", folder_name(top, params))

    def lay_out(self, top, params, slack=None, makeflags=""):
        """What make pnr-layout does before the flow, then the reports that the flow leaves."""
        code, output = self.run("scripts/pnr_stamp.py", "prepare", "--work", self.work(top, params), top, *params,
                                makeflags=makeflags)
        if code:
            raise RuntimeError(f"pnr_stamp.py prepare failed: {output}")
        fake_reports(self.work(top, params), top, slack)

    def table(self, lines):
        write(os.path.join(self.path, "test.list"), "".join(f"{line}\n" for line in lines))
        return self.run("scripts/pnr_table.py", "--list", "test.list", "--out", "build")

    def edit(self, path, old, new):
        full = os.path.join(self.path, path)
        with open(full) as handle:
            text = handle.read()
        if old not in text:
            raise RuntimeError(f"no '{old}' in {path}")
        write(full, text.replace(old, new, 1))


def main():
    failed = []
    list_lines = [" ".join([top] + params) for top, params in LAYOUTS]

    def case(name, code, output, passes, *expected):
        missing = [text for text in expected if text not in output]
        if (code == 0) != passes or missing:
            failed.append(name)
            print(f"FAIL: {name}, exit code {code}, expected {'0' if passes else 'not 0'}"
                  + (f", no '{missing[0]}' in the output" if missing else ""))
            print("\n".join(f"    {line}" for line in output.splitlines()))
        else:
            print(f"pnr_scripts_test: {name}: PASS")

    with tempfile.TemporaryDirectory(prefix="pnr_scripts_test.") as temp:
        tree = Tree(temp)
        print(f"pnr_scripts_test: tree copied to {temp}")
        for top, params in LAYOUTS:
            tree.lay_out(top, params)
        htu_stamp = os.path.join(tree.work("rsc_htu", ["STEPS", "2"]), "layout.stamp")

        # Stamps of this tree
        case("matching stamps pass", *tree.table(list_lines), True, "PASS: 2 of 2 layouts pass")
        tree.lay_out("rsc_htu", ["STEPS", "2"], {("fast", "hold"): -0.01})
        case("matching stamp, negative hold slack fails", *tree.table(list_lines), False,
             "rsc_htu (STEPS 2): negative hold slack at the fast corner", "1 of 2 layouts pass")
        tree.lay_out("rsc_htu", ["STEPS", "2"])
        case("folder mode reads the stamps", *tree.run("scripts/pnr_table.py", "--out", "build"), True,
             "PASS: 2 of 2 layouts pass")

        # Changed inputs
        tree.edit("rtl/rsc_htu.sv", "endmodule", "endmodule\n// edited")
        case("changed RTL file fails the layouts that hold it", *tree.table(list_lines), False,
             "rsc_htu (STEPS 2): changed since the layout: rtl/rsc_htu.sv", "1 of 2 layouts pass")
        tree.edit("rtl/rsc_htu.sv", "endmodule\n// edited", "endmodule")
        case("restored RTL file passes", *tree.table(list_lines), True, "PASS: 2 of 2 layouts pass")
        tree.edit("rtl/rsc_pkg.sv", "endpackage", "endpackage\n// edited")
        case("changed package fails every layout", *tree.table(list_lines), False,
             "rsc_ingress_pnr: changed since the layout: rtl/rsc_pkg.sv",
             "rsc_htu (STEPS 2): changed since the layout: rtl/rsc_pkg.sv", "0 of 2 layouts pass")
        tree.edit("rtl/rsc_pkg.sv", "endpackage\n// edited", "endpackage")
        tree.edit("syn/units/rsc_ingress_pnr.sv", "endmodule", "endmodule\n// edited")
        case("changed layout top fails its own layout only", *tree.table(list_lines), False,
             "rsc_ingress_pnr: changed since the layout: syn/units/rsc_ingress_pnr.sv", "1 of 2 layouts pass")
        tree.edit("syn/units/rsc_ingress_pnr.sv", "endmodule\n// edited", "endmodule")
        tree.edit("syn/config.mk", "DIE_SIDE_rsc_ingress_pnr = 200", "DIE_SIDE_rsc_ingress_pnr = 240")
        case("changed flow setting fails its own layout only", *tree.table(list_lines), False,
             "rsc_ingress_pnr: flow settings of syn/config.mk changed since the layout: CORE_AREA, DIE_AREA",
             "1 of 2 layouts pass")
        tree.edit("syn/config.mk", "DIE_SIDE_rsc_ingress_pnr = 240", "DIE_SIDE_rsc_ingress_pnr = 200")
        tree.edit("syn/config.mk", "DIE_SIDE_rsc_ingress_pnr = 200", "DIE_SIDE_rsc_ingress_pnr = 200\n# edited")
        case("comment in the flow settings passes", *tree.table(list_lines), True, "PASS: 2 of 2 layouts pass")
        tree.edit("syn/config.mk", "DIE_SIDE_rsc_ingress_pnr = 200\n# edited", "DIE_SIDE_rsc_ingress_pnr = 200")
        tree.edit("syn/config.mk", "export CORNERS = slow fast", "export CORNERS = slow")
        case("changed common flow setting fails every layout", *tree.table(list_lines), False,
             "rsc_htu (STEPS 2): flow settings of syn/config.mk changed since the layout: CORNERS",
             "0 of 2 layouts pass")
        tree.edit("syn/config.mk", "export CORNERS = slow", "export CORNERS = slow fast")
        tree.edit("rtl/rsc_large.f", "rtl/rsc_htu.sv\n", "")
        case("file dropped from the RTL list fails", *tree.table(list_lines), False,
             "rsc_htu (STEPS 2): no module rsc_htu in syn/units or the RTL file list")
        tree.edit("rtl/rsc_large.f", "rtl/rsc_min_tree.sv\n", "rtl/rsc_htu.sv\nrtl/rsc_min_tree.sv\n")

        # Missing, unreadable and foreign stamps
        with open(htu_stamp) as handle:
            stamp = handle.read()
        os.remove(htu_stamp)
        case("missing stamp fails", *tree.table(list_lines), False,
             "rsc_htu (STEPS 2): no input stamp", "a layout started before make pnr wrote stamps has none")
        write(htu_stamp, stamp + "garbage\n")
        case("unreadable stamp fails", *tree.table(list_lines), False, "cannot parse 'garbage'")
        code, output = tree.run("scripts/pnr_stamp.py", "show", "rsc_htu", "STEPS", "1")
        write(htu_stamp, output)
        case("stamp of other DESIGN_PARAMS fails", *tree.table(list_lines), False,
             "laid out with DESIGN_PARAMS 'STEPS 1', now 'STEPS 2'")
        write(htu_stamp, stamp)
        case("restored stamp passes", *tree.table(list_lines), True, "PASS: 2 of 2 layouts pass")

        # Settings on the make command line
        tree.lay_out("rsc_htu", ["STEPS", "2"], makeflags=" -j2 -- NUM_CORES=1 PNR_ENTRY=rsc_htu\\ STEPS\\ 2 "
                     "PLACE_DENSITY=0.5 GRT_LAYER_ADJUSTMENT=Metal2\\ 0.3 DESIGN=rsc_htu")
        case("layout with command-line settings fails", *tree.table(list_lines), False,
             "laid out with the make command-line settings "
             "'GRT_LAYER_ADJUSTMENT=Metal2 0.3 PLACE_DENSITY=0.5', now none")
        tree.lay_out("rsc_htu", ["STEPS", "2"],
                     makeflags=" -- NUM_CORES=1 PNR_ENTRY=rsc_htu\\ STEPS\\ 2 BUILD=large")
        case("layout with run settings only passes", *tree.table(list_lines), True, "PASS: 2 of 2 layouts pass")

        # List lines without the STEPS that picks a unit's settings
        os.rename(tree.work("rsc_htu", ["STEPS", "2"]), tree.work("rsc_htu", []))
        case("top with STEPS but none in DESIGN_PARAMS fails", *tree.table(["rsc_ingress_pnr", "rsc_htu"]),
             False, "rsc_htu: rsc_htu has a STEPS parameter, so DESIGN_PARAMS must give STEPS")
        case("STEPS on a top without it fails", *tree.table(["rsc_ingress_pnr STEPS 2"]), False,
             "rsc_ingress_pnr has no STEPS parameter")
        os.rename(tree.work("rsc_htu", []), tree.work("rsc_htu", ["STEPS", "2"]))
        code, output = tree.run("scripts/pnr_stamp.py", "prepare", "--work", tree.work("rsc_htu", []), "rsc_htu")
        case("layout without STEPS is refused", code, output, False, "must give STEPS")

        # Work folder kept or cleared before the flow
        reports = os.path.join(tree.work("rsc_htu", ["STEPS", "2"]), "reports")
        code, output = tree.run("scripts/pnr_stamp.py", "prepare", "--work",
                                tree.work("rsc_htu", ["STEPS", "2"]), "rsc_htu", "STEPS", "2")
        kept = os.path.isdir(reports)
        case("matching folder is resumed", code if kept else 1, output + ("" if kept else "\nreports removed"),
             True, "resuming")
        case("resumed folder still passes", *tree.table(list_lines), True, "PASS: 2 of 2 layouts pass")
        tree.edit("syn/rsc.sdc", "\n", "\n# edited\n")
        code, output = tree.run("scripts/pnr_stamp.py", "prepare", "--work",
                                tree.work("rsc_htu", ["STEPS", "2"]), "rsc_htu", "STEPS", "2")
        kept = os.path.isdir(reports)
        case("folder of other inputs is cleared", 1 if kept else code, output + ("\nreports kept" if kept else ""),
             True, "starting over", "changed since the layout: syn/rsc.sdc")
        case("cleared folder fails on missing reports", *tree.table(list_lines), False,
             "rsc_htu (STEPS 2): missing", "rsc_ingress_pnr: changed since the layout: syn/rsc.sdc")

    if failed:
        print(f"FAIL: pnr_scripts_test, {len(failed)} cases fail: {', '.join(failed)}")
        return 1
    print("PASS: pnr_scripts_test, every case")
    return 0


if __name__ == "__main__":
    sys.exit(main())
