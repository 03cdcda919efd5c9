// Cover points on the snoop responses of one core, bound into fl2_snoop_port
module fl2_snoop_port_cov
  import fl2_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic cr_forward,
    input logic [3:0] cr_snoop,
    input logic [4:0] cr_resp,
    input logic write_pending,
    input logic cd_capture,
    input logic cd_known,
    input logic withdraw
);

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // Answer classes as {IsShared, PassDirty, DataTransfer}
  localparam logic [2:0] ANSWER_INVALID = 3'b000;
  localparam logic [2:0] ANSWER_KEPT = 3'b100;
  localparam logic [2:0] ANSWER_CLEAN_DATA = 3'b001;
  localparam logic [2:0] ANSWER_KEPT_DATA = 3'b101;
  localparam logic [2:0] ANSWER_DIRTY_DATA = 3'b011;
  localparam logic [2:0] ANSWER_KEPT_DIRTY_DATA = 3'b111;

  logic [2:0] answer;
  logic read_shared;
  logic clean_shared;
  logic clean_invalid;
  logic make_invalid;

  assign answer = {cr_resp[CR_IS_SHARED], cr_resp[CR_PASS_DIRTY], cr_resp[CR_DATA_TRANSFER]};
  assign read_shared = cr_forward && cr_snoop == ACSNOOP_READ_SHARED;
  assign clean_shared = cr_forward && cr_snoop == ACSNOOP_CLEAN_SHARED;
  assign clean_invalid = cr_forward && cr_snoop == ACSNOOP_CLEAN_INVALID;
  assign make_invalid = cr_forward && cr_snoop == ACSNOOP_MAKE_INVALID;

  // ReadShared answers
  cover_rs_invalid :
  cover property (read_shared && answer == ANSWER_INVALID);
  cover_rs_kept :
  cover property (read_shared && answer == ANSWER_KEPT);
  cover_rs_clean_data :
  cover property (read_shared && answer == ANSWER_CLEAN_DATA);
  cover_rs_kept_data :
  cover property (read_shared && answer == ANSWER_KEPT_DATA);
  cover_rs_dirty_data :
  cover property (read_shared && answer == ANSWER_DIRTY_DATA);
  cover_rs_kept_dirty_data :
  cover property (read_shared && answer == ANSWER_KEPT_DIRTY_DATA);

  // CleanShared answers
  cover_cs_invalid :
  cover property (clean_shared && answer == ANSWER_INVALID);
  cover_cs_kept :
  cover property (clean_shared && answer == ANSWER_KEPT);
  cover_cs_clean_data :
  cover property (clean_shared && answer == ANSWER_CLEAN_DATA);
  cover_cs_kept_data :
  cover property (clean_shared && answer == ANSWER_KEPT_DATA);
  cover_cs_dirty_data :
  cover property (clean_shared && answer == ANSWER_DIRTY_DATA);
  cover_cs_kept_dirty_data :
  cover property (clean_shared && answer == ANSWER_KEPT_DIRTY_DATA);

  // CleanInvalid answers. IsShared is only legal while a write of the line is pending.
  cover_ci_invalid :
  cover property (clean_invalid && answer == ANSWER_INVALID);
  cover_ci_clean_data :
  cover property (clean_invalid && answer == ANSWER_CLEAN_DATA);
  cover_ci_dirty_data :
  cover property (clean_invalid && answer == ANSWER_DIRTY_DATA);
  cover_ci_write_pending :
  cover property (clean_invalid && answer == ANSWER_KEPT && write_pending);

  // MakeInvalid answers
  cover_mi_invalid :
  cover property (make_invalid && answer == ANSWER_INVALID);
  cover_mi_dirty_data :
  cover property (make_invalid && answer == ANSWER_DIRTY_DATA);
  cover_mi_write_pending :
  cover property (make_invalid && answer == ANSWER_KEPT && write_pending);

  // Data travelling with a write-back
  cover_rs_write_pending :
  cover property (read_shared && answer == ANSWER_KEPT && write_pending);

  // CD ahead of its CR, and a snoop withdrawn for a held line
  cover_cd_before_cr :
  cover property (cd_capture && !cd_known);
  cover_snoop_withdrawn :
  cover property (withdraw);

endmodule

bind fl2_snoop_port fl2_snoop_port_cov u_snoop_port_cov (
    .clk(clk),
    .rst_n(rst_n),
    .cr_forward(cr_forward),
    .cr_snoop(snoop_q[cr_entry_q]),
    .cr_resp(cr_resp_q),
    .write_pending(write_pending),
    .cd_capture(cd_capture),
    .cd_known(cd_known),
    .withdraw(withdraw)
);
