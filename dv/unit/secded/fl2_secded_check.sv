// Exhaustive single and double flips through one encoder and decoder width
module fl2_secded_check #(
    parameter int unsigned DATA_W = 64,
    parameter int unsigned WORDS  = 100
) (
    output logic done,
    output int unsigned errors,
    output longint unsigned checks
);

  localparam int unsigned CHECK_W = fl2_pkg::secded_check_bits(DATA_W);
  localparam int unsigned CODE_W = DATA_W + CHECK_W;

  typedef logic [DATA_W-1:0] data_t;
  typedef logic [CHECK_W-1:0] check_t;
  typedef logic [CODE_W-1:0] code_t;

  data_t enc_data;
  check_t enc_check;
  data_t dec_data;
  check_t dec_check;
  data_t dec_corrected;
  logic dec_single;
  logic dec_double;

  // Reference columns, sorted from the full list of odd-weight vectors
  int unsigned columns[$];
  longint unsigned single_count;
  longint unsigned double_count;

  fl2_secded_enc #(
      .DATA_W(DATA_W)
  ) u_enc (
      .data (enc_data),
      .check(enc_check)
  );

  fl2_secded_dec #(
      .DATA_W(DATA_W)
  ) u_dec (
      .data(dec_data),
      .check(dec_check),
      .corrected(dec_corrected),
      .single_error(dec_single),
      .double_error(dec_double)
  );

  function automatic void build_columns();
    int unsigned candidates[$];
    for (int unsigned value = 0; value < (1 << CHECK_W); value++) begin
      if ($countones(value) >= 3 && $countones(value) % 2 == 1) candidates.push_back(value);
    end
    candidates.sort() with ($countones(item) * (1 << 16) + item);
    if (candidates.size() < DATA_W)
      $fatal(1, "%0d check bits cannot cover %0d bits", CHECK_W, DATA_W);
    for (int unsigned index = 0; index < DATA_W; index++) columns.push_back(candidates[index]);
  endfunction

  function automatic check_t reference_check(data_t data);
    check_t check;
    check = '0;
    for (int unsigned index = 0; index < DATA_W; index++) begin
      if (data[index]) check ^= check_t'(columns[index]);
    end
    return check;
  endfunction

  // Reference decode: 0 clean, 1 corrected, 2 uncorrectable
  function automatic int unsigned reference_class(code_t code, output data_t fixed);
    check_t syndrome;
    syndrome = reference_check(code[DATA_W-1:0]) ^ code[CODE_W-1:DATA_W];
    fixed = code[DATA_W-1:0];
    if (syndrome == '0) return 0;
    if ($countones(syndrome) == 1) return 1;
    for (int unsigned index = 0; index < DATA_W; index++) begin
      if (syndrome == check_t'(columns[index])) begin
        fixed[index] = ~fixed[index];
        return 1;
      end
    end
    return 2;
  endfunction

  function automatic data_t random_data(int unsigned word);
    data_t value;
    case (word)
      0: return '0;
      1: return '1;
      2: return data_t'(1);
      default: begin
        value = '0;
        for (int unsigned chunk = 0; chunk < DATA_W; chunk += 32) begin
          value = (value << 32) ^ data_t'($urandom);
        end
        return value;
      end
    endcase
  endfunction

  task automatic decode(code_t code, data_t data, int unsigned flips);
    data_t fixed;
    int unsigned wanted;

    dec_data  = code[DATA_W-1:0];
    dec_check = code[CODE_W-1:DATA_W];
    #1;
    checks++;
    wanted = reference_class(code, fixed);
    if (flips == 1 && (wanted != 1 || fixed !== data)) $fatal(1, "reference model broken");
    if (flips == 2 && wanted != 2) $fatal(1, "reference model broken");
    if (dec_single !== (wanted == 1) || dec_double !== (wanted == 2)) begin
      errors++;
      $error("width %0d code %h with %0d flips: single %b double %b, expected class %0d", DATA_W,
             code, flips, dec_single, dec_double, wanted);
    end else if (wanted != 2 && dec_corrected !== fixed) begin
      errors++;
      $error("width %0d code %h: corrected %h, expected %h", DATA_W, code, dec_corrected, fixed);
    end
  endtask

  initial begin : run
    data_t data;
    code_t code;

    done = 1'b0;
    errors = 0;
    checks = 0;
    single_count = 0;
    double_count = 0;
    build_columns();

    for (int unsigned word = 0; word < WORDS; word++) begin
      data = random_data(word);
      enc_data = data;
      #1;
      checks++;
      if (enc_check !== reference_check(data)) begin
        errors++;
        $error("width %0d data %h: check %h, expected %h", DATA_W, data, enc_check,
               reference_check(data));
      end
      code = {enc_check, data};
      decode(code, data, 0);

      for (int unsigned first = 0; first < CODE_W; first++) begin
        decode(code ^ (code_t'(1) << first), data, 1);
        single_count++;
        for (int unsigned second = first + 1; second < CODE_W; second++) begin
          decode(code ^ (code_t'(1) << first) ^ (code_t'(1) << second), data, 2);
          double_count++;
        end
      end

      // Arbitrary words, classified by the reference
      for (int unsigned trial = 0; trial < 16; trial++) begin
        code = {check_t'($urandom), random_data(3)};
        decode(code, code[DATA_W-1:0], 3);
      end
    end

    $display("secded %0d+%0d: %0d words, %0d single flips, %0d double flips, %0d checks", DATA_W,
             CHECK_W, WORDS, single_count, double_count, checks);
    done = 1'b1;
  end

endmodule
