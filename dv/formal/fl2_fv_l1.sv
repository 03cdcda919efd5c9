// Abstract ACE L1 for the proofs, holding a few lines of one L2 set
//
// The core keeps the real ACE state of each of its lines and the value of the watched
// byte of line 0, and every choice it makes (which line, which request, when, how a
// snoop is answered) comes from a free input, limited to what ACE and the L1 obligations
// of the specification allow. It has at most one transaction and one snoop of its own
// in flight. The lines outnumber the L2 ways, so the L2 must evict them.
module fl2_fv_l1
  import fl2_pkg::*;
#(
    parameter int unsigned CORE = 0,
    parameter int unsigned STALL_LIMIT = 4,
    parameter int unsigned LINES = 3,
    localparam int unsigned LINE_IDX_W = $clog2(LINES)
) (
    input logic clk,
    input logic rst_n,

    // Lines of the L1, line 0 being the watched one, and the watched byte
    input line_addr_t [LINES-1:0] lines,
    input logic [OFFSET_W-1:0] watch_offset,
    input logic [7:0] next_value,

    // Free choices
    input logic choose_issue,
    input logic [LINE_IDX_W-1:0] choose_line,
    input op_e choose_op,
    input logic choose_store,
    input logic choose_drop,
    input logic choose_keep,
    input logic choose_pass,
    input logic choose_data,
    input logic choose_answer,
    input logic choose_ack,
    input logic choose_rready,
    input logic choose_bready,
    input logic choose_acready,
    input logic [BEAT_BYTES-1:0] choose_wstrb,
    input beat_data_t choose_beat,

    // ACE, read side
    output logic arvalid,
    input logic arready,
    output logic [ACE_ID_W-1:0] arid,
    output logic [ADDR_W-1:0] araddr,
    output logic [7:0] arlen,
    output logic [2:0] arsize,
    output logic [1:0] arburst,
    output logic [3:0] arsnoop,
    output logic [1:0] ardomain,
    input logic rvalid,
    output logic rready,
    input beat_data_t rdata,
    input logic [3:0] rresp,
    input logic rlast,
    output logic rack,

    // ACE, write side
    output logic awvalid,
    input logic awready,
    output logic [ACE_ID_W-1:0] awid,
    output logic [ADDR_W-1:0] awaddr,
    output logic [7:0] awlen,
    output logic [2:0] awsize,
    output logic [1:0] awburst,
    output logic [2:0] awsnoop,
    output logic [1:0] awdomain,
    output logic wvalid,
    input logic wready,
    output beat_data_t wdata,
    output logic [BEAT_BYTES-1:0] wstrb,
    output logic wlast,
    input logic bvalid,
    output logic bready,
    input logic [1:0] bresp,
    output logic wack,

    // ACE, snoop side
    input logic acvalid,
    output logic acready,
    input logic [ADDR_W-1:0] acaddr,
    input logic [3:0] acsnoop,
    output logic crvalid,
    input logic crready,
    output logic [4:0] crresp,
    output logic cdvalid,
    input logic cdready,
    output beat_data_t cddata,
    output logic cdlast,

    // Seen by the harness
    output logic [LINES-1:0][2:0] state,
    output logic [7:0] value,
    output logic [LINE_IDX_W-1:0] tx_line,
    output op_e tx_op,
    output logic tx_active,
    output logic tx_read,
    output logic store,
    output logic [7:0] store_value,
    output logic nosnoop_issue,
    output logic nosnoop_write,
    output logic nosnoop_done,
    output logic [7:0] nosnoop_value,
    output logic read_beat,
    output logic read_nosnoop,
    output logic write_pending,
    output logic busy,
    output logic [7:0] busy_cycles
);

  localparam logic [2:0] L1_I = 3'd0;
  localparam logic [2:0] L1_SC = 3'd1;
  localparam logic [2:0] L1_SD = 3'd2;
  localparam logic [2:0] L1_UC = 3'd3;
  localparam logic [2:0] L1_UD = 3'd4;

  typedef enum logic [2:0] {
    TX_IDLE,
    TX_AR,
    TX_R,
    TX_RACK,
    TX_AW,
    TX_B,
    TX_WACK
  } tx_e;

  tx_e tx_q;
  op_e op_q;
  logic [LINE_IDX_W-1:0] line_q;
  logic aw_done_q;
  logic [BEAT_IDX_W:0] w_count_q;
  logic [BEAT_IDX_W:0] r_count_q;
  logic [3:0] rresp_q;
  logic [7:0] r_value_q;
  logic [7:0] w_value_q;
  logic [BEAT_BYTES-1:0] wstrb_q;
  logic [LINES-1:0][2:0] state_q;
  logic [7:0] value_q;

  logic snoop_busy_q;
  logic [3:0] snoop_q;
  logic [LINE_IDX_W-1:0] snoop_line_q;
  logic snoop_known_q;
  logic cr_pending_q;
  logic [4:0] crresp_q;
  logic [BEAT_IDX_W:0] cd_count_q;
  logic cd_watched_q;
  logic [7:0] cd_value_q;

  logic [BEAT_IDX_W-1:0] watch_beat;
  logic [3:0] watch_lane;
  assign watch_beat = watch_offset[OFFSET_W-1-:BEAT_IDX_W];
  assign watch_lane = watch_offset[3:0];

  // Request legality by line state
  function automatic logic op_legal(op_e op, logic [2:0] line_state);
    case (line_state)
      // MakeInvalid is left out, because it discards the last written value
      L1_I:
      return op inside {OP_READ_SHARED, OP_READ_UNIQUE, OP_MAKE_UNIQUE, OP_READ_NOSNOOP,
                        OP_WRITE_NOSNOOP, OP_CLEAN_SHARED, OP_CLEAN_INVALID};
      L1_SC:
      return op inside {OP_READ_UNIQUE, OP_CLEAN_UNIQUE, OP_MAKE_UNIQUE, OP_CLEAN_SHARED, OP_EVICT};
      L1_SD: return op inside {OP_CLEAN_UNIQUE, OP_WRITE_BACK, OP_WRITE_CLEAN};
      L1_UC: return op inside {OP_EVICT, OP_CLEAN_SHARED};
      L1_UD: return op inside {OP_WRITE_BACK, OP_WRITE_CLEAN};
      default: return 1'b0;
    endcase
  endfunction

  function automatic logic [3:0] read_snoop(op_e op);
    case (op)
      OP_READ_SHARED: return ARSNOOP_READ_SHARED;
      OP_READ_UNIQUE: return ARSNOOP_READ_UNIQUE;
      OP_CLEAN_UNIQUE: return ARSNOOP_CLEAN_UNIQUE;
      OP_MAKE_UNIQUE: return ARSNOOP_MAKE_UNIQUE;
      OP_CLEAN_SHARED: return ARSNOOP_CLEAN_SHARED;
      OP_CLEAN_INVALID: return ARSNOOP_CLEAN_INVALID;
      OP_MAKE_INVALID: return ARSNOOP_MAKE_INVALID;
      default: return ARSNOOP_READ_NOSNOOP;
    endcase
  endfunction

  function automatic logic [2:0] write_snoop(op_e op);
    case (op)
      OP_WRITE_BACK: return AWSNOOP_WRITE_BACK;
      OP_WRITE_CLEAN: return AWSNOOP_WRITE_CLEAN;
      OP_EVICT: return AWSNOOP_EVICT;
      default: return AWSNOOP_WRITE_NOSNOOP;
    endcase
  endfunction

  function automatic logic [7:0] byte_of(beat_data_t beat, logic [3:0] lane);
    return beat[lane*8+:8];
  endfunction

  // Snooped line
  logic [LINE_IDX_W-1:0] ac_line;
  logic ac_known;

  always_comb begin
    ac_line  = '0;
    ac_known = 1'b0;
    for (int unsigned index = 0; index < LINES; index++) begin
      if (addr_line(acaddr) == lines[index]) begin
        ac_line  = LINE_IDX_W'(index);
        ac_known = 1'b1;
      end
    end
  end

  // Handshakes
  logic issue;
  logic ar_fire;
  logic r_fire;
  logic aw_fire;
  logic w_fire;
  logic b_fire;
  logic ac_fire;
  logic cr_fire;
  logic cd_fire;
  logic quiet;
  logic r_first;
  logic r_done;
  logic write_outstanding;
  logic w_sent;
  logic watched;

  assign quiet = tx_q == TX_IDLE && !snoop_busy_q && cd_count_q == '0;
  assign issue = quiet && choose_issue && op_legal(choose_op, state_q[choose_line]);
  assign ar_fire = arvalid && arready;
  assign r_fire = rvalid && rready;
  assign aw_fire = awvalid && awready;
  assign w_fire = wvalid && wready;
  assign b_fire = bvalid && bready;
  assign ac_fire = acvalid && acready;
  assign cr_fire = crvalid && crready;
  assign cd_fire = cdvalid && cdready;
  assign r_first = r_fire && r_count_q == '0;
  assign r_done = r_fire && rlast;
  assign w_sent = op_q == OP_EVICT || w_count_q == (BEAT_IDX_W + 1)'(BEATS_PER_LINE);
  assign watched = line_q == '0;

  // Data travels with a WriteBack or WriteClean from AWVALID until B
  assign write_outstanding = op_q inside {OP_WRITE_BACK, OP_WRITE_CLEAN} &&
      tx_q inside {TX_AW, TX_B};

  // Read channel
  assign arvalid = tx_q == TX_AR;
  assign arid = ACE_ID_W'(CORE);
  assign araddr = {lines[line_q], {OFFSET_W{1'b0}}};
  assign arlen = 8'd3;
  assign arsize = 3'd4;
  assign arburst = BURST_INCR;
  assign arsnoop = read_snoop(op_q);
  assign ardomain = op_q == OP_READ_NOSNOOP ? DOMAIN_SYSTEM : 2'b10;
  assign rready = tx_q == TX_R && choose_rready;
  assign rack = tx_q == TX_RACK && choose_ack;

  // Write channel
  assign awvalid = tx_q == TX_AW && !aw_done_q;
  assign awid = ACE_ID_W'(CORE);
  assign awaddr = {lines[line_q], {OFFSET_W{1'b0}}};
  assign awlen = 8'd3;
  assign awsize = 3'd4;
  assign awburst = BURST_INCR;
  assign awsnoop = write_snoop(op_q);
  assign awdomain = op_q == OP_WRITE_NOSNOOP ? DOMAIN_SYSTEM : 2'b10;
  assign wvalid = tx_q == TX_AW && !w_sent;
  assign wlast = w_count_q == (BEAT_IDX_W + 1)'(BEATS_PER_LINE - 1);
  assign bready = tx_q == TX_B && choose_bready;
  assign wack = tx_q == TX_WACK && choose_ack;

  always_comb begin
    wdata = choose_beat;
    wstrb = op_q == OP_WRITE_NOSNOOP ? choose_wstrb : '1;
    if (watched && w_count_q[BEAT_IDX_W-1:0] == watch_beat) begin
      wdata[watch_lane*8+:8] = w_value_q;
      if (op_q == OP_WRITE_NOSNOOP) wstrb = wstrb_q;
    end
  end

  // Snoop channels
  assign acready = !snoop_busy_q && cd_count_q == '0 && choose_acready;
  assign crvalid = cr_pending_q;
  assign crresp  = crresp_q;
  assign cdvalid = cd_count_q != '0 && !cr_pending_q;
  assign cdlast  = cd_count_q == (BEAT_IDX_W + 1)'(1);

  always_comb begin
    cddata = choose_beat;
    if (cd_watched_q &&
        (BEAT_IDX_W + 1)'(BEATS_PER_LINE) - cd_count_q == (BEAT_IDX_W + 1)'(watch_beat)) begin
      cddata[watch_lane*8+:8] = cd_value_q;
    end
  end

  // Snoop answer and the state it leaves, taken from the line state when the CR is given.
  // A snoop of a line the core never uses finds it Invalid.
  logic [2:0] snooped_state;
  logic [2:0] snoop_state;
  logic [4:0] snoop_resp;

  assign snooped_state = snoop_known_q ? state_q[snoop_line_q] : L1_I;

  always_comb begin
    logic dirty;
    logic unique_state;
    dirty = snooped_state inside {L1_UD, L1_SD};
    unique_state = snooped_state inside {L1_UC, L1_UD};
    snoop_state = L1_I;
    snoop_resp = '0;
    snoop_resp[CR_WAS_UNIQUE] = unique_state;
    if (write_outstanding && snoop_known_q && snoop_line_q == line_q) begin
      snoop_resp[CR_IS_SHARED] = 1'b1;
      if (snoop_q == ACSNOOP_READ_SHARED || snoop_q == ACSNOOP_CLEAN_SHARED) begin
        snoop_state = snooped_state == L1_I ? L1_I : L1_SC;
      end
    end else if (snooped_state != L1_I) begin
      case (snoop_q)
        ACSNOOP_READ_SHARED: begin
          snoop_resp[CR_DATA_TRANSFER] = dirty || choose_data;
          if (dirty && !choose_pass) begin
            snoop_resp[CR_IS_SHARED] = 1'b1;
            snoop_state = L1_SD;
          end else begin
            snoop_resp[CR_PASS_DIRTY] = dirty;
            snoop_resp[CR_IS_SHARED] = choose_keep;
            snoop_state = choose_keep ? L1_SC : L1_I;
          end
        end
        ACSNOOP_CLEAN_SHARED: begin
          snoop_resp[CR_DATA_TRANSFER] = dirty || choose_data;
          snoop_resp[CR_PASS_DIRTY] = dirty;
          snoop_resp[CR_IS_SHARED] = choose_keep;
          if (!choose_keep) snoop_state = L1_I;
          else if (snooped_state == L1_UC && choose_pass) snoop_state = L1_UC;
          else snoop_state = L1_SC;
        end
        ACSNOOP_CLEAN_INVALID: begin
          snoop_resp[CR_DATA_TRANSFER] = dirty || choose_data;
          snoop_resp[CR_PASS_DIRTY] = dirty;
        end
        default: ;
      endcase
    end
  end

  // Line state after the last R beat
  logic answer;
  logic fill;
  logic [2:0] tx_state;

  assign answer = snoop_busy_q && !cr_pending_q && choose_answer;
  assign fill   = tx_q == TX_R && r_done;
  logic [2:0] fill_state;
  logic fill_store;

  assign tx_state = answer && snoop_known_q && snoop_line_q == line_q ? snoop_state :
      state_q[line_q];

  always_comb begin
    fill_state = tx_state;
    fill_store = 1'b0;
    if (rresp_q[1:0] == RESP_OKAY) begin
      case (op_q)
        OP_READ_SHARED, OP_READ_UNIQUE: begin
          if (rresp_q[3]) fill_state = rresp_q[2] ? L1_SD : L1_SC;
          else fill_state = rresp_q[2] ? L1_UD : L1_UC;
        end
        OP_CLEAN_UNIQUE: begin
          // A copy lost to a snoop is either given up or written whole
          if (tx_state == L1_I) begin
            fill_store = choose_keep;
            fill_state = choose_keep ? L1_UD : L1_I;
          end else begin
            fill_state = tx_state == L1_SD ? L1_UD : L1_UC;
          end
        end
        OP_MAKE_UNIQUE: begin
          fill_store = 1'b1;
          fill_state = L1_UD;
        end
        default: ;
      endcase
    end
  end

  logic local_store;

  assign local_store = quiet && !issue && choose_store &&
      state_q[choose_line] inside {L1_UC, L1_UD};

  // Only line 0 carries a numbered value
  assign store = (local_store && choose_line == '0) || (fill && fill_store && watched);
  assign store_value = next_value;

  // Transaction
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      tx_q <= TX_IDLE;
      op_q <= OP_READ_SHARED;
      line_q <= '0;
      aw_done_q <= 1'b0;
      w_count_q <= '0;
      r_count_q <= '0;
      rresp_q <= '0;
      r_value_q <= '0;
      w_value_q <= '0;
      wstrb_q <= '0;
    end else begin
      case (tx_q)
        TX_IDLE: begin
          if (issue) begin
            op_q <= choose_op;
            line_q <= choose_line;
            aw_done_q <= 1'b0;
            w_count_q <= '0;
            r_count_q <= '0;
            w_value_q <= choose_op == OP_WRITE_NOSNOOP ? next_value : value_q;
            wstrb_q <= choose_wstrb | BEAT_BYTES'(1) << watch_lane;
            tx_q <= op_is_write(choose_op) ? TX_AW : TX_AR;
          end
        end
        TX_AR: if (ar_fire) tx_q <= TX_R;
        TX_R: begin
          if (r_fire) r_count_q <= r_count_q + 1'b1;
          if (r_first) rresp_q <= rresp;
          if (r_fire && r_count_q[BEAT_IDX_W-1:0] == watch_beat) begin
            r_value_q <= byte_of(rdata, watch_lane);
          end
          if (r_done) tx_q <= TX_RACK;
        end
        TX_RACK: if (rack) tx_q <= TX_IDLE;
        TX_AW: begin
          if (aw_fire) aw_done_q <= 1'b1;
          if (w_fire) w_count_q <= w_count_q + 1'b1;
          if ((aw_fire || aw_done_q) && (w_sent || (w_fire && wlast))) begin
            tx_q <= TX_B;
          end
        end
        TX_B: if (b_fire) tx_q <= TX_WACK;
        TX_WACK: if (wack) tx_q <= TX_IDLE;
        default: tx_q <= TX_IDLE;
      endcase
    end
  end

  // Snoops
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      snoop_busy_q <= 1'b0;
      snoop_q <= '0;
      snoop_line_q <= '0;
      snoop_known_q <= 1'b0;
      cr_pending_q <= 1'b0;
      crresp_q <= '0;
      cd_count_q <= '0;
      cd_watched_q <= 1'b0;
      cd_value_q <= '0;
    end else begin
      if (ac_fire) begin
        snoop_busy_q <= 1'b1;
        snoop_q <= acsnoop;
        snoop_line_q <= ac_line;
        snoop_known_q <= ac_known;
      end
      if (answer) begin
        cr_pending_q <= 1'b1;
        crresp_q <= snoop_resp;
        cd_watched_q <= snoop_known_q && snoop_line_q == '0;
        cd_value_q <= value_q;
      end
      if (cr_fire) begin
        cr_pending_q <= 1'b0;
        snoop_busy_q <= 1'b0;
        if (crresp_q[CR_DATA_TRANSFER]) cd_count_q <= (BEAT_IDX_W + 1)'(BEATS_PER_LINE);
      end
      if (cd_fire) cd_count_q <= cd_count_q - 1'b1;
    end
  end

  // Line states. A snoop answer and the last R beat may fall in one cycle, on different
  // lines or, with the snoop ordered first, on the same one, so the fill follows the
  // answer. The other steps need a quiet core.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state_q <= '0;
      value_q <= '0;
    end else if (answer || fill) begin
      if (answer && snoop_known_q) state_q[snoop_line_q] <= snoop_state;
      if (fill) begin
        state_q[line_q] <= fill_state;
        if (watched && fill_store) value_q <= next_value;
        else if (watched && op_q inside {OP_READ_SHARED, OP_READ_UNIQUE} &&
                 rresp_q[1:0] == RESP_OKAY) begin
          value_q <= r_count_q[BEAT_IDX_W-1:0] == watch_beat ? byte_of(rdata, watch_lane) :
              r_value_q;
        end
      end
    end else if (issue) begin
      // WriteBack and Evict give the line up when presented, WriteClean leaves it clean
      case (choose_op)
        OP_WRITE_BACK, OP_EVICT: state_q[choose_line] <= L1_I;
        OP_WRITE_CLEAN: state_q[choose_line] <= state_q[choose_line] == L1_UD ? L1_UC : L1_SC;
        default: ;
      endcase
    end else if (local_store) begin
      state_q[choose_line] <= L1_UD;
      if (choose_line == '0) value_q <= next_value;
    end else if (quiet && choose_drop && state_q[choose_line] inside {L1_SC, L1_UC}) begin
      state_q[choose_line] <= L1_I;
    end
  end

  assign state = state_q;
  assign value = value_q;
  assign tx_line = line_q;
  assign tx_op = op_q;
  assign tx_active = tx_q != TX_IDLE;
  assign tx_read = tx_q inside {TX_AR, TX_R, TX_RACK};
  assign nosnoop_issue = issue && choose_op == OP_WRITE_NOSNOOP && choose_line == '0;
  assign nosnoop_value = w_value_q;
  assign nosnoop_write = op_q == OP_WRITE_NOSNOOP && watched && tx_q inside {TX_AW, TX_B};
  assign nosnoop_done = op_q == OP_WRITE_NOSNOOP && watched && tx_q == TX_B && b_fire &&
      bresp == RESP_OKAY;
  assign read_beat = tx_q == TX_R && r_fire && r_count_q[BEAT_IDX_W-1:0] == watch_beat &&
      watched && op_q inside {OP_READ_SHARED, OP_READ_UNIQUE, OP_READ_NOSNOOP} &&
      rresp[1:0] == RESP_OKAY;
  assign read_nosnoop = op_q == OP_READ_NOSNOOP;
  assign write_pending = (write_outstanding && watched) || nosnoop_write;

  // Model invariants: only reachable encodings and counts
  for (genvar index = 0; index < LINES; index++) begin : gen_state_check
    always @(posedge clk) begin
      if (rst_n) inv_l1_state_legal : assert (state_q[index] <= L1_UD);
    end
  end

  always @(posedge clk) begin
    if (rst_n) begin
      inv_l1_tx_legal : assert (tx_q <= TX_WACK && op_q <= OP_EVICT && line_q < LINE_IDX_W'(LINES));
      inv_l1_counts :
      assert (r_count_q <= (BEAT_IDX_W + 1)'(BEATS_PER_LINE) &&
                              w_count_q <= (BEAT_IDX_W + 1)'(BEATS_PER_LINE) &&
                              cd_count_q <= (BEAT_IDX_W + 1)'(BEATS_PER_LINE));
      inv_l1_tx_kind : assert (tx_q inside {TX_IDLE, TX_AW, TX_B, TX_WACK} || !op_is_write(op_q));
      inv_l1_tx_write : assert (!(tx_q inside {TX_AW, TX_B, TX_WACK}) || op_is_write(op_q));
      inv_l1_snoop_steps :
      assert ((!cr_pending_q || snoop_busy_q) && (cd_count_q == '0 || !snoop_busy_q));
      inv_l1_snoop_line : assert (snoop_line_q < LINE_IDX_W'(LINES));
    end
  end

  // Request age, from the handshake to the last response beat
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      busy_cycles <= '0;
    end else if (busy) begin
      busy_cycles <= busy_cycles == '1 ? busy_cycles : busy_cycles + 1'b1;
    end else begin
      busy_cycles <= '0;
    end
  end

  assign busy = (tx_q == TX_R) || (tx_q == TX_B) || (tx_q == TX_AW && aw_done_q);

  // ACE lets an L1 stall its ready signals and its answers as long as it likes, so the
  // proofs of progress bound them here. The core takes one snoop at a time, so AC waits
  // are counted only once the last snoop's data has gone.
  logic [3:0] r_stall_q;
  logic [3:0] b_stall_q;
  logic [3:0] ac_stall_q;
  logic [3:0] cr_wait_q;
  logic [3:0] ack_wait_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      r_stall_q  <= '0;
      b_stall_q  <= '0;
      ac_stall_q <= '0;
      cr_wait_q  <= '0;
      ack_wait_q <= '0;
    end else begin
      r_stall_q <= rvalid && !rready ? r_stall_q + 1'b1 : '0;
      b_stall_q <= bvalid && !bready ? b_stall_q + 1'b1 : '0;
      ac_stall_q <= acvalid && !acready && !snoop_busy_q && cd_count_q == '0 ?
          ac_stall_q + 1'b1 : '0;
      cr_wait_q <= snoop_busy_q && !cr_pending_q ? cr_wait_q + 1'b1 : '0;
      ack_wait_q <= tx_q inside {TX_RACK, TX_WACK} && !rack && !wack ? ack_wait_q + 1'b1 : '0;
    end
  end

  always @(posedge clk) begin
    if (rst_n) begin
      assume (choose_line < LINE_IDX_W'(LINES));
      assume (r_stall_q < 4'(STALL_LIMIT));
      assume (b_stall_q < 4'(STALL_LIMIT));
      assume (ac_stall_q < 4'(STALL_LIMIT));
      assume (cr_wait_q < 4'(STALL_LIMIT));
      assume (ack_wait_q < 4'(STALL_LIMIT));
    end
  end

endmodule
