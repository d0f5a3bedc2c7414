// Capture checker

module zm_mon_cap_chk #(
    parameter ROW_W = 8
) (
    input logic clk,
    input logic rst_n,
    input logic [1:0] state,
    input logic pending,
    input logic [2:0] cause,
    input logic [ROW_W-1:0] kept,
    input logic [ROW_W-1:0] pre,
    input logic [ROW_W-1:0] left,
    input logic write,
    input logic read_issue,
    input logic read_ok,
    input logic beat
);

  localparam logic [1:0] ARMED = 2'd1;
  localparam logic [1:0] POST = 2'd2;
  localparam logic [1:0] DONE = 2'd3;

  // the single port is never read and written in one clock
  a_one_port_use :
  assert property (@(posedge clk) disable iff (!rst_n) !(write && read_issue && read_ok));

  a_read_when_done :
  assert property (@(posedge clk) disable iff (!rst_n) (read_issue && read_ok) |-> (state == DONE));

  // a trigger is pending only while armed, and every record has a cause
  a_pending_armed :
  assert property (@(posedge clk) disable iff (!rst_n) pending |-> (state == ARMED));

  a_cause_after_trigger :
  assert property (@(posedge clk) disable iff (!rst_n)
      ((state == POST) || (state == DONE)) |-> (cause != '0));

  a_kept_within_pre :
  assert property (@(posedge clk) disable iff (!rst_n) (state == POST) |-> (kept <= pre));

  a_post_not_empty :
  assert property (@(posedge clk) disable iff (!rst_n) (state == POST) |-> (left != '0));

  // the record ends only on a beat
  a_post_to_done :
  assert property (@(posedge clk) disable iff (!rst_n)
      ((state == POST) && !beat) |=> (state != DONE));

endmodule

bind zm_mon_cap zm_mon_cap_chk #(
    .ROW_W(ROW_W)
) u_cap_chk (
    .clk(clk),
    .rst_n(rst_n),
    .state(ca_state_q),
    .pending(ca_pending_q),
    .cause(ca_cause_q),
    .kept(ca_kept_q),
    .pre(ca_pre_q),
    .left(ca_left_q),
    .write(ca_we_s1),
    .read_issue(ca_rd_issue_q),
    .read_ok(ca_rd_ok_q),
    .beat(ca_beat)
);
