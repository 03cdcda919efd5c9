// AXI4 memory behind the block's master port
module fl2_tb_axi_mem
  import fl2_pkg::*;
#(
    parameter int unsigned ID_W = MEM_ID_W
) (
    input logic clk,
    input logic rst_n,

    input logic mem_arvalid,
    output logic mem_arready,
    input logic [ID_W-1:0] mem_arid,
    input logic [ADDR_W-1:0] mem_araddr,
    input logic [7:0] mem_arlen,
    input logic [2:0] mem_arsize,
    input logic [1:0] mem_arburst,
    input logic [3:0] mem_arcache,
    input logic [2:0] mem_arprot,
    output logic mem_rvalid,
    input logic mem_rready,
    output logic [ID_W-1:0] mem_rid,
    output logic [BEAT_W-1:0] mem_rdata,
    output logic [1:0] mem_rresp,
    output logic mem_rlast,

    input logic mem_awvalid,
    output logic mem_awready,
    input logic [ID_W-1:0] mem_awid,
    input logic [ADDR_W-1:0] mem_awaddr,
    input logic [7:0] mem_awlen,
    input logic [2:0] mem_awsize,
    input logic [1:0] mem_awburst,
    input logic [3:0] mem_awcache,
    input logic [2:0] mem_awprot,
    input logic mem_wvalid,
    output logic mem_wready,
    input logic [BEAT_W-1:0] mem_wdata,
    input logic [BEAT_BYTES-1:0] mem_wstrb,
    input logic mem_wlast,
    output logic mem_bvalid,
    input logic mem_bready,
    output logic [ID_W-1:0] mem_bid,
    output logic [1:0] mem_bresp
);

  typedef logic [ADDR_W-1:0] addr_t;
  typedef logic [ID_W-1:0] id_t;

  typedef struct {
    longint unsigned serial;
    id_t id;
    addr_t addr;
    logic [7:0] len;
    logic [2:0] size;
    logic [1:0] burst;
    longint unsigned due;
    int unsigned beat;
    logic error;
    int error_beat;
  } read_txn_t;

  typedef struct {
    longint unsigned serial;
    id_t id;
    addr_t addr;
    logic [7:0] len;
    logic [2:0] size;
    logic [1:0] burst;
    longint unsigned due;
    int unsigned beats;
    logic data_done;
    logic error;
    line_data_t data;
    line_strb_t strb;
  } write_txn_t;

  typedef struct {
    beat_data_t data;
    logic [BEAT_BYTES-1:0] strb;
    logic last;
  } write_beat_t;

  // Configuration
  int unsigned image_seed = 1;
  int unsigned latency_min = 20;
  int unsigned latency_max = 60;
  int unsigned ar_stall_pct = 25;
  int unsigned aw_stall_pct = 25;
  int unsigned w_stall_pct = 25;
  int unsigned r_gap_pct = 20;
  int unsigned b_gap_pct = 20;
  int unsigned read_error_permille = 0;
  int unsigned write_error_permille = 0;
  bit error_one_beat = 0;
  bit read_interleave = 0;
  bit read_error_lines[line_addr_t];
  bit write_error_lines[line_addr_t];

  // Counters
  longint unsigned cycle = 0;
  longint unsigned read_count = 0;
  longint unsigned write_count = 0;
  longint unsigned read_beat_count = 0;
  longint unsigned write_beat_count = 0;
  longint unsigned read_error_count = 0;
  longint unsigned write_error_count = 0;
  int unsigned errors = 0;
  int unsigned error_print_limit = 20;

  // Backing store and transactions in flight
  line_data_t store[line_addr_t];
  bit lost_lines[line_addr_t];
  read_txn_t reads[$];
  write_txn_t writes[$];
  write_beat_t write_beats[$];
  longint unsigned next_serial = 0;
  longint unsigned r_serial;
  longint unsigned b_serial;
  logic [63:0] rng_state = 64'h0123_4567_89AB_CDEF;
  int unsigned reset_cycles = 0;

  // Previous master payloads for the AXI stability checks
  logic ar_pending;
  logic aw_pending;
  logic w_pending;
  logic [ID_W+ADDR_W+13-1:0] ar_payload;
  logic [ID_W+ADDR_W+13-1:0] aw_payload;
  logic [BEAT_W+BEAT_BYTES:0] w_payload;

  // Random numbers
  function automatic logic [63:0] next_random();
    rng_state ^= rng_state << 13;
    rng_state ^= rng_state >> 7;
    rng_state ^= rng_state << 17;
    return rng_state;
  endfunction

  function automatic int unsigned random_below(int unsigned bound);
    if (bound == 0) return 0;
    return int'(next_random() % 64'(bound));
  endfunction

  function automatic bit chance_pct(int unsigned pct);
    return random_below(100) < pct;
  endfunction

  function automatic bit chance_permille(int unsigned permille);
    return random_below(1000) < permille;
  endfunction

  function automatic longint unsigned draw_latency();
    if (latency_max <= latency_min) return longint'(latency_min);
    return longint'(latency_min + random_below(latency_max - latency_min + 1));
  endfunction

  // Configuration calls
  function automatic void set_seeds(int unsigned image, int unsigned random);
    image_seed = image;
    rng_state = fl2_tb_axi_mem_pkg::mix64({32'h5EED_0000, random});
    if (rng_state == 0) rng_state = 64'h1;
  endfunction

  function automatic void set_latency(int unsigned minimum, int unsigned maximum);
    latency_min = minimum;
    latency_max = maximum;
  endfunction

  function automatic void set_backpressure(int unsigned ar_pct, int unsigned aw_pct,
                                           int unsigned w_pct, int unsigned r_pct,
                                           int unsigned b_pct);
    ar_stall_pct = ar_pct;
    aw_stall_pct = aw_pct;
    w_stall_pct = w_pct;
    r_gap_pct = r_pct;
    b_gap_pct = b_pct;
  endfunction

  function automatic void set_error_rate(int unsigned read_permille, int unsigned write_permille);
    read_error_permille = read_permille;
    write_error_permille = write_permille;
  endfunction

  function automatic void add_read_error_line(line_addr_t line);
    read_error_lines[line] = 1'b1;
  endfunction

  function automatic void add_write_error_line(line_addr_t line);
    write_error_lines[line] = 1'b1;
  endfunction

  function automatic void clear_error_lines();
    read_error_lines.delete();
    write_error_lines.delete();
  endfunction

  // Backing store access
  function automatic line_data_t initial_line(line_addr_t line);
    return fl2_tb_axi_mem_pkg::initial_line(image_seed, line);
  endfunction

  function automatic line_data_t read_line(line_addr_t line);
    if (store.exists(line)) return store[line];
    return initial_line(line);
  endfunction

  function automatic void write_line(line_addr_t line, line_data_t data);
    store[line] = data;
  endfunction

  function automatic bit line_written(line_addr_t line);
    return store.exists(line);
  endfunction

  function automatic bit line_lost(line_addr_t line);
    return lost_lines.exists(line);
  endfunction

  function automatic int unsigned error_count();
    return errors;
  endfunction

  function automatic int unsigned outstanding();
    return reads.size() + writes.size() + write_beats.size();
  endfunction

  function automatic void clear_counters();
    read_count = 0;
    write_count = 0;
    read_beat_count = 0;
    write_beat_count = 0;
    read_error_count = 0;
    write_error_count = 0;
  endfunction

  function automatic void report();
    $display("fl2_tb_axi_mem: %0d reads, %0d writes, %0d R beats, %0d W beats, %0d read errors and %0d write errors injected, %0d protocol errors",
             read_count, write_count, read_beat_count, write_beat_count, read_error_count,
             write_error_count, errors);
  endfunction

  function automatic void flag(string message);
    errors++;
    if (errors <= error_print_limit) begin
      $display("%t fl2_tb_axi_mem: ERROR cycle %0d: %s", $time, cycle, message);
    end
  endfunction

  // Burst arithmetic
  function automatic addr_t beat_address(addr_t addr, logic [7:0] len, logic [2:0] size,
                                         logic [1:0] burst, int unsigned beat);
    addr_t bytes;
    addr_t aligned;
    addr_t wrap_bytes;
    addr_t base;
    bytes = addr_t'(1) << size;
    aligned = addr & ~(bytes - 1);
    if (burst == BURST_FIXED || beat == 0) return addr;
    if (burst == BURST_WRAP) begin
      wrap_bytes = bytes * (addr_t'(len) + 1);
      base = addr & ~(wrap_bytes - 1);
      return base + ((aligned - base + addr_t'(beat) * bytes) & (wrap_bytes - 1));
    end
    return aligned + addr_t'(beat) * bytes;
  endfunction

  // The block issues full lines only, INCR from the line start. Other shapes are still
  // served, WRAP and FIXED included, after being flagged.
  function automatic bit legal_shape(addr_t addr, logic [7:0] len, logic [2:0] size,
                                     logic [1:0] burst);
    if (len != 8'(BEATS_PER_LINE - 1) || size != 3'($clog2(BEAT_BYTES))) return 1'b0;
    return burst == BURST_INCR && addr[OFFSET_W-1:0] == '0;
  endfunction

  function automatic beat_data_t read_beat(addr_t addr);
    line_data_t line;
    line = read_line(addr_line(addr));
    return line[BEAT_W*addr[OFFSET_W-1:$clog2(BEAT_BYTES)]+:BEAT_W];
  endfunction

  function automatic void write_beat_direct(addr_t addr, write_beat_t beat);
    line_data_t line;
    int unsigned lane;
    line = read_line(addr_line(addr));
    lane = int'(addr[OFFSET_W-1:$clog2(BEAT_BYTES)]);
    for (int b = 0; b < BEAT_BYTES; b++) begin
      if (beat.strb[b]) line[BEAT_W*lane+8*b+:8] = beat.data[8*b+:8];
    end
    store[addr_line(addr)] = line;
  endfunction

  function automatic bit write_in_flight(line_addr_t line);
    foreach (writes[i]) begin
      if (addr_line(writes[i].addr) == line) return 1'b1;
    end
    return 1'b0;
  endfunction

  function automatic bit read_in_flight(line_addr_t line);
    foreach (reads[i]) begin
      if (addr_line(reads[i].addr) == line) return 1'b1;
    end
    return 1'b0;
  endfunction

  // Address channels
  function automatic void accept_read();
    read_txn_t txn;
    line_addr_t line;
    line = addr_line(mem_araddr);
    txn.serial = next_serial++;
    txn.id = mem_arid;
    txn.addr = mem_araddr;
    txn.len = mem_arlen;
    txn.size = mem_arsize;
    txn.burst = mem_arburst;
    txn.due = cycle + draw_latency();
    txn.beat = 0;
    txn.error = read_error_lines.exists(line) || chance_permille(read_error_permille);
    txn.error_beat = error_one_beat ? int'(random_below(int'(mem_arlen) + 1)) : -1;
    read_count++;
    if (txn.error) read_error_count++;

    if (!legal_shape(mem_araddr, mem_arlen, mem_arsize, mem_arburst)) begin
      flag($sformatf("AR shape not allowed: id %0h addr %08h len %0d size %0d burst %0d",
                     mem_arid, mem_araddr, mem_arlen, mem_arsize, mem_arburst));
    end
    foreach (reads[i]) begin
      if (reads[i].id == mem_arid) begin
        flag($sformatf("AR id %0h reused while its read of %08h is in flight", mem_arid,
                       reads[i].addr));
        break;
      end
    end
    if (write_in_flight(line)) begin
      flag($sformatf("AR of line %08h while a write of it is in flight", mem_araddr));
    end
    reads.push_back(txn);
  endfunction

  function automatic void accept_write_address();
    write_txn_t txn;
    line_addr_t line;
    line = addr_line(mem_awaddr);
    txn.serial = next_serial++;
    txn.id = mem_awid;
    txn.addr = mem_awaddr;
    txn.len = mem_awlen;
    txn.size = mem_awsize;
    txn.burst = mem_awburst;
    txn.due = 0;
    txn.beats = 0;
    txn.data_done = 1'b0;
    txn.error = write_error_lines.exists(line) || chance_permille(write_error_permille);
    txn.data = read_line(line);
    txn.strb = '0;
    write_count++;
    if (txn.error) write_error_count++;

    if (!legal_shape(mem_awaddr, mem_awlen, mem_awsize, mem_awburst)) begin
      flag($sformatf("AW shape not allowed: id %0h addr %08h len %0d size %0d burst %0d",
                     mem_awid, mem_awaddr, mem_awlen, mem_awsize, mem_awburst));
    end
    foreach (writes[i]) begin
      if (writes[i].id == mem_awid) begin
        flag($sformatf("AW id %0h reused while its write of %08h is in flight", mem_awid,
                       writes[i].addr));
        break;
      end
    end
    if (write_in_flight(line)) begin
      flag($sformatf("two writes of line %08h in flight", mem_awaddr));
    end
    if (read_in_flight(line)) begin
      flag($sformatf("AW of line %08h while a read of it is in flight", mem_awaddr));
    end
    writes.push_back(txn);
  endfunction

  // W beats go to the oldest write still short of data
  function automatic void match_write_data();
    write_beat_t beat;
    addr_t addr;
    line_addr_t first_line;
    int unsigned lane;
    foreach (writes[i]) begin
      if (writes[i].data_done) continue;
      while (!writes[i].data_done && write_beats.size() > 0) begin
        beat = write_beats.pop_front();
        addr = beat_address(writes[i].addr, writes[i].len, writes[i].size, writes[i].burst,
                            writes[i].beats);
        first_line = addr_line(writes[i].addr);
        if (beat.last != (writes[i].beats == int'(writes[i].len))) begin
          flag($sformatf("WLAST %0d on beat %0d of write of %08h with len %0d", beat.last,
                         writes[i].beats, writes[i].addr, writes[i].len));
        end
        if (addr_line(addr) == first_line) begin
          lane = int'(addr[OFFSET_W-1:$clog2(BEAT_BYTES)]);
          for (int b = 0; b < BEAT_BYTES; b++) begin
            if (beat.strb[b]) begin
              writes[i].data[BEAT_W*lane+8*b+:8] = beat.data[8*b+:8];
              writes[i].strb[BEAT_BYTES*lane+b] = 1'b1;
            end
          end
        end else if (!writes[i].error) begin
          write_beat_direct(addr, beat);
        end
        writes[i].beats++;
        if (writes[i].beats > int'(writes[i].len)) begin
          writes[i].data_done = 1'b1;
          writes[i].due = cycle + draw_latency();
          if (writes[i].error) begin
            lost_lines[first_line] = 1'b1;
          end else begin
            store[first_line] = writes[i].data;
          end
        end
      end
      if (!writes[i].data_done) break;
    end
  endfunction

  // Response choice, oldest per ID and random across IDs
  function automatic int pick_read();
    int candidates[$];
    bit older_same_id;
    foreach (reads[i]) begin
      if (reads[i].beat != 0) begin
        if (!read_interleave) return i;
        candidates.push_back(i);
        continue;
      end
      if (reads[i].due > cycle) continue;
      older_same_id = 1'b0;
      for (int j = 0; j < i; j++) begin
        if (reads[j].id == reads[i].id) older_same_id = 1'b1;
      end
      if (!older_same_id) candidates.push_back(i);
    end
    if (candidates.size() == 0) return -1;
    return candidates[random_below(candidates.size())];
  endfunction

  function automatic int pick_write_response();
    int candidates[$];
    bit older_same_id;
    foreach (writes[i]) begin
      if (!writes[i].data_done || writes[i].due > cycle) continue;
      older_same_id = 1'b0;
      for (int j = 0; j < i; j++) begin
        if (writes[j].id == writes[i].id) older_same_id = 1'b1;
      end
      if (!older_same_id) candidates.push_back(i);
    end
    if (candidates.size() == 0) return -1;
    return candidates[random_below(candidates.size())];
  endfunction

  function automatic int find_read(longint unsigned serial);
    foreach (reads[i]) if (reads[i].serial == serial) return i;
    return -1;
  endfunction

  function automatic int find_write(longint unsigned serial);
    foreach (writes[i]) if (writes[i].serial == serial) return i;
    return -1;
  endfunction

  // Per-cycle behaviour
  task automatic clock_edge();
    int index;
    addr_t addr;
    write_beat_t beat;

    // Completed handshakes
    if (mem_rvalid && mem_rready) begin
      index = find_read(r_serial);
      read_beat_count++;
      if (index >= 0) begin
        reads[index].beat++;
        if (reads[index].beat > int'(reads[index].len)) reads.delete(index);
      end
    end
    if (mem_bvalid && mem_bready) begin
      index = find_write(b_serial);
      if (index >= 0) writes.delete(index);
    end

    // Stability of the master's valid payloads
    if (ar_pending && (!mem_arvalid || ar_payload != {
            mem_arid, mem_araddr, mem_arlen, mem_arsize, mem_arburst
        })) begin
      flag("AR changed or dropped before ARREADY");
    end
    if (aw_pending && (!mem_awvalid || aw_payload != {
            mem_awid, mem_awaddr, mem_awlen, mem_awsize, mem_awburst
        })) begin
      flag("AW changed or dropped before AWREADY");
    end
    if (w_pending && (!mem_wvalid || w_payload != {mem_wdata, mem_wstrb, mem_wlast})) begin
      flag("W changed or dropped before WREADY");
    end
    ar_pending = mem_arvalid && !mem_arready;
    aw_pending = mem_awvalid && !mem_awready;
    w_pending = mem_wvalid && !mem_wready;
    ar_payload = {mem_arid, mem_araddr, mem_arlen, mem_arsize, mem_arburst};
    aw_payload = {mem_awid, mem_awaddr, mem_awlen, mem_awsize, mem_awburst};
    w_payload = {mem_wdata, mem_wstrb, mem_wlast};

    // New requests and data
    if (mem_arvalid && mem_arready) accept_read();
    if (mem_awvalid && mem_awready) accept_write_address();
    if (mem_wvalid && mem_wready) begin
      beat.data = mem_wdata;
      beat.strb = mem_wstrb;
      beat.last = mem_wlast;
      write_beats.push_back(beat);
      write_beat_count++;
    end
    match_write_data();

    // R channel, held while not taken
    if (!(mem_rvalid && !mem_rready)) begin
      index = -1;
      if (!chance_pct(r_gap_pct)) index = pick_read();
      if (index < 0) begin
        mem_rvalid <= 1'b0;
        mem_rid <= '0;
        mem_rdata <= '0;
        mem_rresp <= RESP_OKAY;
        mem_rlast <= 1'b0;
      end else begin
        r_serial = reads[index].serial;
        addr = beat_address(reads[index].addr, reads[index].len, reads[index].size,
                            reads[index].burst, reads[index].beat);
        mem_rvalid <= 1'b1;
        mem_rid <= reads[index].id;
        mem_rlast <= reads[index].beat == int'(reads[index].len);
        if (reads[index].error &&
            (reads[index].error_beat < 0 || reads[index].error_beat == int'(reads[index].beat))) begin
          mem_rresp <= RESP_SLVERR;
          mem_rdata <= {(BEAT_W / 16) {16'hBAD0}};
        end else begin
          mem_rresp <= RESP_OKAY;
          mem_rdata <= read_beat(addr);
        end
      end
    end

    // B channel, held while not taken
    if (!(mem_bvalid && !mem_bready)) begin
      index = -1;
      if (!chance_pct(b_gap_pct)) index = pick_write_response();
      if (index < 0) begin
        mem_bvalid <= 1'b0;
        mem_bid <= '0;
        mem_bresp <= RESP_OKAY;
      end else begin
        b_serial = writes[index].serial;
        mem_bvalid <= 1'b1;
        mem_bid <= writes[index].id;
        mem_bresp <= writes[index].error ? RESP_SLVERR : RESP_OKAY;
      end
    end

    // Ready backpressure
    mem_arready <= !chance_pct(ar_stall_pct);
    mem_awready <= !chance_pct(aw_stall_pct);
    mem_wready <= !chance_pct(w_stall_pct);
  endtask

  // Memory keeps its contents across a reset and drops what is in flight
  task automatic reset_edge();
    if (reset_cycles > 0 && (mem_arvalid === 1'b1 || mem_awvalid === 1'b1 ||
                             mem_wvalid === 1'b1)) begin
      flag($sformatf("valid high in reset: AR %0b AW %0b W %0b", mem_arvalid, mem_awvalid,
                     mem_wvalid));
    end
    reset_cycles++;
    reads.delete();
    writes.delete();
    write_beats.delete();
    ar_pending = 1'b0;
    aw_pending = 1'b0;
    w_pending = 1'b0;
    mem_arready <= 1'b0;
    mem_awready <= 1'b0;
    mem_wready <= 1'b0;
    mem_rvalid <= 1'b0;
    mem_rid <= '0;
    mem_rdata <= '0;
    mem_rresp <= RESP_OKAY;
    mem_rlast <= 1'b0;
    mem_bvalid <= 1'b0;
    mem_bid <= '0;
    mem_bresp <= RESP_OKAY;
  endtask

  initial begin
    int unsigned value;
    if ($value$plusargs("mem_image_seed=%d", value)) image_seed = value;
    if ($value$plusargs("mem_seed=%d", value)) set_seeds(image_seed, value);
    if ($value$plusargs("mem_latency_min=%d", value)) latency_min = value;
    if ($value$plusargs("mem_latency_max=%d", value)) latency_max = value;
    mem_arready = 1'b0;
    mem_awready = 1'b0;
    mem_wready = 1'b0;
    mem_rvalid = 1'b0;
    mem_rid = '0;
    mem_rdata = '0;
    mem_rresp = RESP_OKAY;
    mem_rlast = 1'b0;
    mem_bvalid = 1'b0;
    mem_bid = '0;
    mem_bresp = RESP_OKAY;
  end

  always @(posedge clk) begin
    cycle++;
    if (!rst_n) begin
      reset_edge();
    end else begin
      reset_cycles = 0;
      clock_edge();
    end
  end

endmodule
