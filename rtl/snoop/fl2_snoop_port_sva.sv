// Assertions on one snoop port, bound into fl2_snoop_port
module fl2_snoop_port_sva
  import fl2_pkg::*;
#(
    parameter int unsigned PORT_ID = 0
) (
    input logic clk,
    input logic rst_n,

    // ACE snoop channels
    input logic acvalid,
    input logic acready,
    input logic [ADDR_W-1:0] acaddr,
    input logic [3:0] acsnoop,
    input logic [2:0] acprot,
    input logic crvalid,
    input logic crready,
    input logic [4:0] crresp,
    input logic cdvalid,
    input logic cdready,
    input logic cdlast,

    // Banks
    input logic [NUM_BANKS-1:0] req_valid,
    input logic [NUM_BANKS-1:0] req_ready,
    input snp_req_t [NUM_BANKS-1:0] req,
    input logic [NUM_BANKS-1:0] cr_valid,
    input logic [NUM_BANKS-1:0] cr_ready,
    input snp_cr_t [NUM_BANKS-1:0] cr,
    input logic [NUM_BANKS-1:0] cd_valid,
    input logic [NUM_BANKS-1:0] cd_ready,
    input snp_cd_t [NUM_BANKS-1:0] cd,

    // Holds and announce
    input logic [READ_SLOTS+WRITE_RECORDS-1:0] hold_valid,
    input line_addr_t [READ_SLOTS+WRITE_RECORDS-1:0] hold_line,
    input logic snoop_valid,
    input line_addr_t snoop_line,
    input logic hold_all
);

  localparam int unsigned HOLD_ENTRIES = READ_SLOTS + WRITE_RECORDS;

  logic ac_fire;
  logic cr_fire;
  logic cd_fire;
  logic held;

  assign ac_fire = acvalid && acready;
  assign cr_fire = crvalid && crready;
  assign cd_fire = cdvalid && cdready;

  // Reset at the previous edge. The announce check reads the previous cycle, whose sample
  // predates a reset, so it skips the first cycle after one.
  logic was_reset;

  always_ff @(posedge clk) was_reset <= !rst_n;

  always_comb begin
    held = 1'b0;
    for (int k = 0; k < HOLD_ENTRIES; k++) begin
      if (hold_valid[k] && hold_line[k] == addr_line(acaddr)) held = 1'b1;
    end
  end

  // AC
  ac_stable :
  assert property (@(posedge clk) disable iff (!rst_n) acvalid && !acready |=> acvalid && $stable(
      acaddr
  ) && $stable(
      acsnoop
  ) && $stable(
      acprot
  ))
  else $error("snoop port %0d: AC changed before its handshake", PORT_ID);

  ac_quiet_after_reset :
  assert property (@(posedge clk) !rst_n |=> !acvalid)
  else $error("snoop port %0d: ACVALID in the cycle after reset", PORT_ID);

  ac_shape :
  assert property (@(posedge clk) disable iff (!rst_n)
    acvalid |-> acaddr[OFFSET_W-1:0] == '0 && acprot == 3'b000)
  else $error("snoop port %0d: AC not line aligned or ACPROT not zero", PORT_ID);

  ac_not_held :
  assert property (@(posedge clk) disable iff (!rst_n) acvalid |-> !held)
  else $error("snoop port %0d: AC for held line %0h", PORT_ID, addr_line(acaddr));

  // hold_all withdraws every snoop at its check, so no AC rises while it is high. An AC
  // already on the channel when it rises stays until its handshake.
  ac_not_raised_under_hold_all :
  assert property (@(posedge clk) disable iff (!rst_n) hold_all && !acvalid |=> !acvalid)
  else $error("snoop port %0d: AC raised while every snoop was held", PORT_ID);

  ac_announced :
  assert property (@(posedge clk) disable iff (!rst_n || was_reset)
    acvalid |-> snoop_valid && snoop_line == addr_line(
      acaddr
  ) && $past(
      snoop_valid
  ))
  else $error("snoop port %0d: AC without an announce in the cycle before", PORT_ID);

  // Bank side handshakes
  cr_route_stable :
  assert property (@(posedge clk) disable iff (!rst_n) (cr_valid & ~cr_ready) != '0 |=> $stable(
      cr_valid
  ) && $stable(
      cr
  ))
  else $error("snoop port %0d: CR to the bank changed before it was taken", PORT_ID);

  cr_one_bank :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(cr_valid))
  else $error("snoop port %0d: CR sent to several banks", PORT_ID);

  cd_one_bank :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(cd_valid))
  else $error("snoop port %0d: CD sent to several banks", PORT_ID);

  intake_one :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(req_valid & req_ready))
  else $error("snoop port %0d: two snoops taken in one cycle", PORT_ID);

  // CR and CD counts follow AC, and each goes back to the bank that sent the snoop
  typedef struct {
    int unsigned bank;
    mshr_idx_t   tag;
  } origin_t;

  origin_t queued[$];
  origin_t issued[$];
  origin_t cr_origin[$];
  origin_t cd_origin[$];
  line_addr_t queued_line[$];
  int unsigned ac_count_q;
  int unsigned cr_count_q;
  int unsigned cd_beat_q;
  int unsigned cd_fwd_beat_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      queued.delete();
      queued_line.delete();
      issued.delete();
      cr_origin.delete();
      cd_origin.delete();
      ac_count_q <= 0;
      cr_count_q <= 0;
      cd_beat_q <= 0;
      cd_fwd_beat_q <= 0;
    end else begin
      for (int b = 0; b < NUM_BANKS; b++) begin
        if (req_valid[b] && req_ready[b]) begin
          queued.push_back('{bank: b, tag: req[b].tag});
          queued_line.push_back(req[b].line);
        end
      end

      if (ac_fire) begin
        int found;
        found = -1;
        for (int i = 0; i < queued.size(); i++) begin
          if (found < 0 && queued_line[i] == addr_line(acaddr)) found = i;
        end
        assert (found >= 0)
        else
          $error(
              "snoop port %0d: AC for line %0h that no bank asked for", PORT_ID, addr_line(acaddr)
          );
        if (found >= 0) begin
          issued.push_back(queued[found]);
          queued.delete(found);
          queued_line.delete(found);
        end
        ac_count_q <= ac_count_q + 1;
      end

      if (cr_fire) begin
        assert (cr_count_q < ac_count_q)
        else $error("snoop port %0d: more CR than AC", PORT_ID);
        cr_count_q <= cr_count_q + 1;
        if (issued.size() != 0) begin
          cr_origin.push_back(issued[0]);
          if (crresp[CR_DATA_TRANSFER]) cd_origin.push_back(issued[0]);
          void'(issued.pop_front());
        end
      end

      if (cd_fire) begin
        assert (cdlast == (cd_beat_q == BEATS_PER_LINE - 1))
        else $error("snoop port %0d: CDLAST on the wrong beat", PORT_ID);
        cd_beat_q <= (cd_beat_q == BEATS_PER_LINE - 1) ? 0 : cd_beat_q + 1;
      end

      for (int b = 0; b < NUM_BANKS; b++) begin
        if (cr_valid[b] && cr_ready[b]) begin
          assert (cr_origin.size() != 0 && cr_origin[0].bank == b && cr_origin[0].tag == cr[b].tag)
          else
            $error(
                "snoop port %0d: CR routed to bank %0d with tag %0d out of AC order",
                PORT_ID,
                b,
                cr[b].tag
            );
          if (cr_origin.size() != 0) void'(cr_origin.pop_front());
        end
        if (cd_valid[b] && cd_ready[b]) begin
          assert (cd_origin.size() != 0 && cd_origin[0].bank == b && cd_origin[0].tag == cd[b].tag)
          else
            $error(
                "snoop port %0d: CD routed to bank %0d with tag %0d out of order",
                PORT_ID,
                b,
                cd[b].tag
            );
          assert (cd[b].last == (cd_fwd_beat_q == BEATS_PER_LINE - 1))
          else $error("snoop port %0d: CD last on the wrong beat towards the bank", PORT_ID);
          cd_fwd_beat_q <= (cd_fwd_beat_q == BEATS_PER_LINE - 1) ? 0 : cd_fwd_beat_q + 1;
          if (cd_fwd_beat_q == BEATS_PER_LINE - 1 && cd_origin.size() != 0)
            void'(cd_origin.pop_front());
        end
      end
    end
  end

endmodule

bind fl2_snoop_port fl2_snoop_port_sva #(
    .PORT_ID(PORT_ID)
) u_snoop_port_sva (
    .clk(clk),
    .rst_n(rst_n),
    .acvalid(ace.acvalid),
    .acready(ace.acready),
    .acaddr(ace.acaddr),
    .acsnoop(ace.acsnoop),
    .acprot(ace.acprot),
    .crvalid(ace.crvalid),
    .crready(ace.crready),
    .crresp(ace.crresp),
    .cdvalid(ace.cdvalid),
    .cdready(ace.cdready),
    .cdlast(ace.cdlast),
    .req_valid(snp.req_valid),
    .req_ready(snp.req_ready),
    .req(snp.req),
    .cr_valid(snp.cr_valid),
    .cr_ready(snp.cr_ready),
    .cr(snp.cr),
    .cd_valid(snp.cd_valid),
    .cd_ready(snp.cd_ready),
    .cd(snp.cd),
    .hold_valid(hold.hold_valid),
    .hold_line(hold.hold_line),
    .snoop_valid(hold.snoop_valid),
    .snoop_line(hold.snoop_line),
    .hold_all(hold.hold_all)
);
