// Every bank's fills and write-backs gathered for the AXI4 master
interface fl2_mem_bus_if;
  import fl2_pkg::*;

  logic [NUM_BANKS-1:0] ar_valid;
  logic [NUM_BANKS-1:0] ar_ready;
  mshr_idx_t [NUM_BANKS-1:0] ar_id;
  line_addr_t [NUM_BANKS-1:0] ar_line;

  logic [NUM_BANKS-1:0] r_valid;
  logic [NUM_BANKS-1:0] r_ready;
  mshr_idx_t r_id;
  beat_data_t r_data;
  logic [1:0] r_resp;
  logic r_last;

  logic [NUM_BANKS-1:0] aw_valid;
  logic [NUM_BANKS-1:0] aw_ready;
  wb_idx_t [NUM_BANKS-1:0] aw_id;
  line_addr_t [NUM_BANKS-1:0] aw_line;
  logic [NUM_BANKS-1:0] aw_work;

  logic [NUM_BANKS-1:0] w_valid;
  logic [NUM_BANKS-1:0] w_ready;
  beat_data_t [NUM_BANKS-1:0] w_data;
  logic [NUM_BANKS-1:0][BEAT_BYTES-1:0] w_strb;
  logic [NUM_BANKS-1:0] w_last;

  logic [NUM_BANKS-1:0] b_valid;
  wb_idx_t b_id;
  logic [1:0] b_resp;

  modport banks(
      output ar_valid,
      output ar_id,
      output ar_line,
      input ar_ready,
      input r_valid,
      input r_id,
      input r_data,
      input r_resp,
      input r_last,
      output r_ready,
      output aw_valid,
      output aw_id,
      output aw_line,
      output aw_work,
      input aw_ready,
      output w_valid,
      output w_data,
      output w_strb,
      output w_last,
      input w_ready,
      input b_valid,
      input b_id,
      input b_resp
  );

  modport master(
      input ar_valid,
      input ar_id,
      input ar_line,
      output ar_ready,
      output r_valid,
      output r_id,
      output r_data,
      output r_resp,
      output r_last,
      input r_ready,
      input aw_valid,
      input aw_id,
      input aw_line,
      input aw_work,
      output aw_ready,
      input w_valid,
      input w_data,
      input w_strb,
      input w_last,
      output w_ready,
      output b_valid,
      output b_id,
      output b_resp
  );
endinterface
