#!/usr/bin/env python3
"""Self-test of check_budgets.py on a made-up agent of two units."""

import subprocess
import sys
import tempfile
import unittest
from pathlib import Path

HERE = Path(__file__).resolve().parent
sys.path.insert(0, str(HERE))
import check_budgets  # noqa: E402

# The agent: a request from the L1 enters left (an agent port), left drives
# right over data_o (the link, bit 1 through two inverters of the top) and
# passes the request on to right over pass_o (a feedthrough), and right
# answers on rsp_o (an agent port). The strap reaches both units through
# inverters, the reset through a synchronizer of two flops, and a tie cell
# holds right's spare input.
NETLIST = """
module tiny_left(clk_i, rst_ni, strap_i, req_i, data_o, pass_o);
  input clk_i;
  input rst_ni;
  input strap_i;
  input [1:0] req_i;
  output [1:0] data_o;
  output pass_o;
  assign pass_o = req_i[0];
endmodule

module tiny_right(clk_i, rst_ni, strap_i, data_i, pass_i, spare_i, rsp_o);
  input clk_i;
  input rst_ni;
  input strap_i;
  input [1:0] data_i;
  input pass_i;
  input spare_i;
  output rsp_o;
endmodule

module tiny_top(clk_i, rst_ni, strap_i, req_i, rsp_o);
  input clk_i;
  input rst_ni;
  input strap_i;
  input [1:0] req_i;
  output rsp_o;
  wire [1:0] data;
  wire pass;
  wire data_inverted;
  wire data_buffered;
  wire strap_inverted;
  wire strap_buffered;
  wire sync_first;
  wire sync_second;
  wire sync_buffered;
  wire high;
  wire low;
  DFFASRHQNx1_ASAP7_75t_R \\u_sync.q[0]  (.QN(sync_first), .CLK(clk_i), .D(high), .RESETN(rst_ni), .SETN(high));
  DFFASRHQNx1_ASAP7_75t_R \\u_sync.q[1]  (.QN(sync_second), .CLK(clk_i), .D(sync_first), .RESETN(rst_ni), .SETN(high));
  INVx1_ASAP7_75t_R _1_ (.Y(sync_buffered), .A(sync_second));
  INVx1_ASAP7_75t_R _2_ (.Y(data_inverted), .A(data[1]));
  INVx2_ASAP7_75t_R _3_ (.Y(data_buffered), .A(data_inverted));
  INVx1_ASAP7_75t_R _4_ (.Y(strap_inverted), .A(strap_i));
  INVx1_ASAP7_75t_R _5_ (.Y(strap_buffered), .A(strap_inverted));
  TIEHIx1_ASAP7_75t_R _6_ (.H(high));
  TIELOx1_ASAP7_75t_R _7_ (.L(low));
  tiny_left \\g_side[0].u_left  (
    .clk_i(clk_i),
    .rst_ni(sync_buffered),
    .strap_i(strap_buffered),
    .req_i({ req_i[1], req_i[0] }),
    .data_o(data),
    .pass_o(pass)
  );
  tiny_right u_right (
    .clk_i(clk_i),
    .rst_ni(sync_buffered),
    .strap_i(strap_buffered),
    .data_i({ data_buffered, data[0] }),
    .pass_i(pass),
    .spare_i(low),
    .rsp_o(rsp_o)
  );
endmodule
"""

LIBERTY = """
library (tiny) {
  cell (INVx1_ASAP7_75t_R) {
    pin (A) { direction : input; }
    pin (Y) { direction : output; function : "!A"; }
  }
  cell (INVx2_ASAP7_75t_R) {
    pin (A) { direction : input; }
    pin (Y) { direction : output; function : "!A"; }
  }
  cell (DFFASRHQNx1_ASAP7_75t_R) {
    ff (IQN, IQNN) { clocked_on : "CLK"; next_state : "!D"; }
    pin (CLK) { direction : input; clock : true; }
    pin (D) { direction : input; }
    pin (RESETN) { direction : input; }
    pin (SETN) { direction : input; }
    pin (QN) { direction : output; function : "IQN"; }
  }
  cell (TIEHIx1_ASAP7_75t_R) {
    pin (H) { direction : output; function : "1"; }
  }
  cell (TIELOx1_ASAP7_75t_R) {
    pin (L) { direction : output; function : "0"; }
  }
}
"""

# Built like the agent's own SDC: a third of the cycle on every port, the L1
# budgets by name, then the unit's budget file
SDC = """
set clock_period 3000
set clock_port [get_ports clk_i]
create_clock -name clk -period $clock_period $clock_port
create_clock -name clk_ports -period $clock_period
set_clock_uncertainty 60 [all_clocks]
set data_inputs [delete_from_list [all_inputs] $clock_port]
@DEFAULTS@
set_input_delay -clock clk_ports -max 600 [get_ports -quiet {req_i*}]
set_output_delay -clock clk_ports -max 1340 [get_ports -quiet rsp_o]
set_input_delay -clock clk_ports -min 30 $data_inputs
set_output_delay -clock clk_ports -min -20 [all_outputs]
set_false_path -from [get_ports strap_i*]
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $data_inputs
set_load 2.0 [all_outputs]
set_input_delay -clock clk_ports -max 400 [get_ports rst_ni]
@BUDGETS@
"""
DEFAULTS = """
set_input_delay -clock clk_ports -max [expr {0.33 * $clock_period}] $data_inputs
set_output_delay -clock clk_ports -max [expr {0.33 * $clock_period}] [all_outputs]
"""
READ_BUDGETS = """
if {[info exists ::env(UNIT_BUDGETS)]} {
  source $::env(UNIT_BUDGETS)
}
"""

# o + i is exactly 3,040 on both links, and the agent ports are as tight as the agent's
CLOSING = {
    "left": """
set_output_delay -clock clk_ports -max 1500 [get_ports {data_o[0] data_o[1]}]
set_output_delay -clock clk_ports -max 1000 [get_ports {pass_o}]
set_input_delay -clock clk_ports -max 700 [get_ports {req_i[0] req_i[1]}]
""",
    "right": """
set_input_delay -clock clk_ports -max 1540 [get_ports {data_i[0] data_i[1]}]
set_input_delay -clock clk_ports -max 2040 [get_ports {pass_i}]
""",
}

LAYOUTS = ["left=g_side[0].u_left", "right=u_right"]


class Case:
    def __init__(self, folder, budgets=None, extra=None, defaults=True, reads_budgets=True, netlist=NETLIST):
        self.folder = Path(folder)
        budgets = dict(CLOSING if budgets is None else budgets)
        for layout, text in (extra or {}).items():
            budgets[layout] = budgets.get(layout, "") + text
        (self.folder / "budgets").mkdir()
        for layout, text in budgets.items():
            (self.folder / "budgets" / f"{layout}.sdc").write_text(text)
        sdc = SDC.replace("@DEFAULTS@", DEFAULTS if defaults else "")
        sdc = sdc.replace("@BUDGETS@", READ_BUDGETS if reads_budgets else "")
        (self.folder / "agent.sdc").write_text(sdc)
        (self.folder / "agent.v").write_text(netlist)
        (self.folder / "cells.lib").write_text(LIBERTY)

    def run(self):
        command = [sys.executable, str(HERE / "check_budgets.py"), "--top", "tiny_top",
                   "--netlist", str(self.folder / "agent.v"), "--sdc", str(self.folder / "agent.sdc"),
                   "--budgets", str(self.folder / "budgets"), "--liberty", str(self.folder / "cells.lib")] + LAYOUTS
        result = subprocess.run(command, capture_output=True, text=True)
        return result.returncode, result.stdout + result.stderr


class CheckBudgets(unittest.TestCase):
    def check_case(self, expect_pass, *needles, **options):
        with tempfile.TemporaryDirectory() as folder:
            status, output = Case(folder, **options).run()
        lines = output.strip().splitlines()
        self.assertTrue(lines, output)
        self.assertEqual(lines[-1], "PASS" if expect_pass else "FAIL", output)
        self.assertEqual(status, 0 if expect_pass else 1, output)
        for needle in needles:
            self.assertIn(needle, output)
        return output

    def test_closing_budgets_pass(self):
        output = self.check_case(True, "links 8 (3 between units, 5 to agent ports, 2 of them false paths)",
                                 "least margin 0 ps")
        self.assertIn("at agent ports 0 ps", output)

    def test_short_link_through_inverters_fails(self):
        self.check_case(False, "link", "left.data_o[1] o 1500 -> right.data_i[1] i 1539",
                        "expected o+i >= 3040, seen 3039", "least margin -1 ps",
                        extra={"right": "set_input_delay -clock clk_ports -max 1539 [get_ports {data_i[1]}]\n"})

    def test_feedthrough_link_fails(self):
        self.check_case(False, "left.pass_o o 900 -> right.pass_i i 2040",
                        extra={"left": "set_output_delay -clock clk_ports -max 900 [get_ports pass_o]\n"})

    def test_looser_than_agent_input_fails(self):
        self.check_case(False, "agent", "agent req_i[0] 600 -> left.req_i[0] 599",
                        "expected the unit's input delay >= 600",
                        extra={"left": "set_input_delay -clock clk_ports -max 599 [get_ports {req_i[0]}]\n"})

    def test_looser_than_agent_output_fails(self):
        self.check_case(False, "right.rsp_o 1000 -> agent rsp_o 1340",
                        extra={"right": "set_output_delay -clock clk_ports -max 1000 [get_ports rsp_o]\n"})

    def test_port_without_max_delay_fails(self):
        # Without the default third of a cycle only the tied input is left bare
        output = self.check_case(False, "right.spare_i: no max input delay", defaults=False)
        self.assertNotIn("strap_i: no max", output)

    def test_changed_min_delay_fails(self):
        self.check_case(False, "right.pass_i: min input delay 10, expected 30",
                        extra={"right": "set_input_delay -clock clk_ports -min 10 [get_ports pass_i]\n"})

    def test_delay_on_the_core_clock_fails(self):
        self.check_case(False, "left.pass_o: output delay on clk, expected clk_ports",
                        extra={"left": "set_output_delay -clock clk -max 1000 [get_ports pass_o]\n"})

    def test_false_path_on_one_side_fails(self):
        self.check_case(False, "is a false path on one side only",
                        extra={"left": "set_false_path -to [get_ports pass_o]\n"})

    def test_missing_budget_file_fails(self):
        self.check_case(False, "right: no budget file", budgets={"left": CLOSING["left"]})

    def test_unknown_port_in_budgets_fails(self):
        self.check_case(False, "right.sdc: get_ports pass_x matches no port",
                        extra={"right": "set_input_delay -clock clk_ports -max 2040 [get_ports {pass_x}]\n"})

    def test_unread_budgets_fail(self):
        self.check_case(False, "the SDC never reads", "link", reads_budgets=False)

    def test_unknown_command_fails(self):
        self.check_case(False, "no stand-in for the SDC command set_case_analysis",
                        extra={"left": "set_case_analysis 0 [get_ports pass_o]\n"})

    def test_multicycle_path_fails(self):
        self.check_case(False, "right.rsp_o: multicycle_path on the port",
                        extra={"right": "set_multicycle_path 2 -setup -to [get_ports rsp_o]\n"})

    def test_netlist_without_links_fails(self):
        unlinked = NETLIST.replace(".pass_i(pass)", ".pass_i(low)").replace(
            ".data_i({ data_buffered, data[0] })", ".data_i({ low, low })")
        self.check_case(False, "links 5 (0 between units", "no link between units was found", netlist=unlinked,
                        budgets={"left": CLOSING["left"], "right": ""})


class AgentConstraints(unittest.TestCase):
    """The agent's own SDC, read through the stand-ins."""

    def test_agent_sdc_reads(self):
        ports = [("clk_i", "input"), ("rst_ni", "input")]
        ports += [(f"stop_id_i[{index}]", "input") for index in (3, 2, 1, 0)]
        ports += [("ring_req_i[1]", "input"), ("ring_req_i[0]", "input"), ("ring_req_o[0]", "output"),
                  ("core_req_valid_i", "input"), ("core_rsp_o[0]", "output"), ("apb_prdata_o[0]", "output")]
        constraints = check_budgets.evaluate_sdc(HERE / "tst_l2c.sdc", ports)
        self.assertEqual(constraints.error, "")
        self.assertEqual(constraints.clock_bits(), {"clk_i"})
        self.assertEqual(constraints.false_path_bits(), {f"stop_id_i[{index}]" for index in range(4)})
        for bit, direction in ports[1:]:
            self.assertIsNotNone(constraints.max_delay(bit, direction), bit)
            self.assertTrue(all(constraints.entries(bit, direction, "min").values()), bit)


if __name__ == "__main__":
    unittest.main()
