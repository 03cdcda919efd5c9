// Assertions on the array controller, bound into fl2_array_ctrl
module fl2_array_ctrl_sva
  import fl2_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic init_done,
    input logic tag_rd_en,
    input set_idx_t tag_rd_set,
    input logic tag_wr_en,
    input set_idx_t tag_wr_set,
    input logic data_en,
    input way_mask_t tag_rd_single,
    input way_mask_t tag_rd_double,
    input logic [WORDS_PER_LINE-1:0] data_rd_single,
    input logic [WORDS_PER_LINE-1:0] data_rd_double
);

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // Bank access
  assert property (!init_done |-> !(tag_rd_en || tag_wr_en || data_en))
  else $error("bank accessed the arrays before tag initialisation ended");

  assert property (!(tag_rd_en && tag_wr_en && tag_rd_set == tag_wr_set))
  else $error("tag read and write of set %0d in one cycle", tag_rd_set);

  // Initialisation takes one cycle per set and then stays done
  assert property ($rose(rst_n) |-> !init_done)
  else $error("init_done high right after reset");

  assert property ($rose(rst_n) |-> ##SETS_PER_BANK init_done)
  else $error("tag initialisation did not end after %0d cycles", SETS_PER_BANK);

  assert property (init_done |=> init_done)
  else $error("init_done fell without a reset");

  // A word is never both corrected and uncorrectable
  assert property ((tag_rd_single & tag_rd_double) == '0)
  else $error("tag way flagged single and double");

  assert property ((data_rd_single & data_rd_double) == '0)
  else $error("data word flagged single and double");

endmodule

bind fl2_array_ctrl fl2_array_ctrl_sva u_array_ctrl_sva (
    .clk(clk),
    .rst_n(rst_n),
    .init_done(arr.init_done),
    .tag_rd_en(arr.tag_rd_en),
    .tag_rd_set(arr.tag_rd_set),
    .tag_wr_en(arr.tag_wr_en),
    .tag_wr_set(arr.tag_wr_set),
    .data_en(arr.data_en),
    .tag_rd_single(arr.tag_rd_single),
    .tag_rd_double(arr.tag_rd_double),
    .data_rd_single(arr.data_rd_single),
    .data_rd_double(arr.data_rd_double)
);
