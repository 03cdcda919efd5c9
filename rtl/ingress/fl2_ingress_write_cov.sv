// Cover points on the write buffer of one port, bound into fl2_ingress_write
module fl2_ingress_write_cov
  import fl2_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic init_done,
    input logic awvalid,
    input logic awready,
    input logic aw_reserved_class,
    input logic [$clog2(WRITE_BUFS):0] free_count,
    input logic unsupported
);

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // A WriteBack, WriteClean or Evict that takes the entry kept for it
  cover_reserved_entry :
  cover property (awvalid && awready && aw_reserved_class && free_count == 1);
  cover_write_bufs_full :
  cover property (init_done && awvalid && !awready);
  cover_write_unsupported :
  cover property (unsupported);

endmodule

bind fl2_ingress_write fl2_ingress_write_cov u_ingress_write_cov (
    .clk(clk),
    .rst_n(rst_n),
    .init_done(init_done),
    .awvalid(awvalid),
    .awready(awready),
    .aw_reserved_class(aw_reserved_class),
    .free_count(free_count),
    .unsupported(unsupported)
);
