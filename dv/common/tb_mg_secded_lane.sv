// SECDED test lane

module tb_mg_secded_lane #(
    parameter string       NAME   = "secded",
    parameter int unsigned DATA_W = 32,
    parameter int unsigned STAGES = 1,
    parameter bit          FIXED  = 1'b0
) (
    input  logic        clk_i,
    input  logic        rst_ni,
    input  logic        traffic_i,
    input  logic        sweep_i,
    output logic        idle_o,
    output int unsigned singles_o,
    output int unsigned doubles_o,
    output int unsigned errors_o
);

  localparam int unsigned CHECK_W = mg_secded_pkg::check_width(DATA_W);
  localparam int unsigned CODE_W = DATA_W + CHECK_W;

  typedef enum int unsigned {
    CLEAN,
    SINGLE,
    DOUBLE
  } kind_e;

  typedef struct {
    logic [DATA_W-1:0] data;
    logic [CODE_W-1:0] flip;
    kind_e kind;
  } stimulus_t;

  typedef struct {
    logic [DATA_W-1:0] data;
    kind_e kind;
    int unsigned cycle;
  } expected_t;

  logic [DATA_W-1:0] enc_data;
  logic [CODE_W-1:0] enc_code;
  logic dec_valid;
  logic [CODE_W-1:0] dec_code;
  logic out_valid;
  logic [DATA_W-1:0] out_data;
  logic out_sec;
  logic out_ded;

  stimulus_t stimuli[$];
  expected_t expected[$];
  stimulus_t issued;
  bit encoder_checked;
  int unsigned cycle;

  if (FIXED) begin : g_fixed
    mg_secded_39_32_enc u_enc (
        .data_i(enc_data),
        .code_o(enc_code)
    );

    mg_secded_39_32_dec #(
        .STAGES(STAGES)
    ) u_dec (
        .clk_i  (clk_i),
        .rst_ni (rst_ni),
        .valid_i(dec_valid),
        .code_i (dec_code),
        .valid_o(out_valid),
        .data_o (out_data),
        .sec_o  (out_sec),
        .ded_o  (out_ded)
    );
  end else begin : g_generic
    mg_secded_enc #(
        .DATA_W(DATA_W)
    ) u_enc (
        .data_i(enc_data),
        .code_o(enc_code)
    );

    mg_secded_dec #(
        .DATA_W(DATA_W),
        .STAGES(STAGES)
    ) u_dec (
        .clk_i  (clk_i),
        .rst_ni (rst_ni),
        .valid_i(dec_valid),
        .code_i (dec_code),
        .valid_o(out_valid),
        .data_o (out_data),
        .sec_o  (out_sec),
        .ded_o  (out_ded)
    );
  end

  function automatic logic [DATA_W-1:0] random_data();
    logic [DATA_W-1:0] value;
    value = '0;
    for (int unsigned offset = 0; offset < DATA_W; offset += 32) begin
      value = DATA_W'({value, $urandom});
    end
    return value;
  endfunction

  function automatic stimulus_t make(kind_e kind, int unsigned first, int unsigned second);
    stimulus_t item;
    item.data = random_data();
    item.kind = kind;
    item.flip = '0;
    if (kind != CLEAN) begin
      item.flip[first] = 1'b1;
    end
    if (kind == DOUBLE) begin
      item.flip[second] = 1'b1;
    end
    return item;
  endfunction

  task automatic fail(string what);
    errors_o++;
    $error("%s: %s", NAME, what);
  endtask

  // Check the code itself: data passes through, every data column has odd
  // weight of three or more and differs from the others, and the code is linear
  task automatic check_encoder();
    logic [CHECK_W-1:0] columns[DATA_W];
    logic [ CODE_W-1:0] code_a;
    logic [ CODE_W-1:0] code_b;
    logic [ DATA_W-1:0] data_a;
    logic [ DATA_W-1:0] data_b;

    for (int unsigned index = 0; index < DATA_W; index++) begin
      enc_data = DATA_W'(1) << index;
      #1ps;
      columns[index] = enc_code[CODE_W-1:DATA_W];
      if (enc_code[DATA_W-1:0] !== enc_data) begin
        fail($sformatf("data bit %0d not passed through", index));
      end
      if ($countones(columns[index]) < 3 || $countones(columns[index]) % 2 == 0) begin
        fail($sformatf("column %0d is %b", index, columns[index]));
      end
      for (int unsigned other = 0; other < index; other++) begin
        if (columns[other] == columns[index]) begin
          fail($sformatf("columns %0d and %0d are equal", other, index));
        end
      end
    end

    for (int unsigned round = 0; round < 100; round++) begin
      data_a   = random_data();
      data_b   = random_data();
      enc_data = data_a;
      #1ps;
      code_a   = enc_code;
      enc_data = data_b;
      #1ps;
      code_b   = enc_code;
      enc_data = data_a ^ data_b;
      #1ps;
      if (enc_code !== (code_a ^ code_b)) begin
        fail("code is not linear");
      end
    end
    $display("%s: encoder checked, %0d data and %0d check bits", NAME, DATA_W, CHECK_W);
  endtask

  initial begin
    enc_data = '0;
    dec_valid = 1'b0;
    dec_code = '0;
    singles_o = 0;
    doubles_o = 0;
    errors_o = 0;
    cycle = 0;
    encoder_checked = 1'b0;
    check_encoder();
    encoder_checked = 1'b1;
  end

  // Queue traffic on request: random words, or every single and double flip
  initial begin
    int unsigned choice;
    wait (encoder_checked);
    forever begin
      @(posedge clk_i);
      if (traffic_i && stimuli.size() < 4) begin
        choice = $urandom_range(2);
        case (choice)
          0: stimuli.push_back(make(CLEAN, 0, 0));
          1: stimuli.push_back(make(SINGLE, $urandom_range(CODE_W - 1), 0));
          default: begin
            int unsigned first;
            int unsigned second;
            first  = $urandom_range(CODE_W - 1);
            second = (first + $urandom_range(CODE_W - 1, 1)) % CODE_W;
            stimuli.push_back(make(DOUBLE, first, second));
          end
        endcase
      end
      if (sweep_i) begin
        for (int unsigned first = 0; first < CODE_W; first++) begin
          stimuli.push_back(make(SINGLE, first, 0));
          for (int unsigned second = first + 1; second < CODE_W; second++) begin
            stimuli.push_back(make(DOUBLE, first, second));
          end
        end
        wait (!sweep_i);
      end
    end
  end

  assign idle_o = encoder_checked && stimuli.size() == 0 && expected.size() == 0 && !dec_valid;

  // Drive on the falling edge with random gaps, and without gaps in reset so
  // the first clock after it holds a word
  always @(negedge clk_i) begin
    dec_valid = 1'b0;
    if (stimuli.size() != 0 && (!rst_ni || $urandom_range(99) < 80)) begin
      issued   = stimuli.pop_front();
      enc_data = issued.data;
      #1ps;
      dec_code  = enc_code ^ issued.flip;
      dec_valid = 1'b1;
    end
  end

  // Words in flight are lost in reset
  always @(negedge rst_ni) begin
    expected.delete();
  end

  always @(posedge clk_i) begin
    expected_t item;

    cycle++;
    if (rst_ni && dec_valid) begin
      item.data  = issued.data;
      item.kind  = issued.kind;
      item.cycle = cycle;
      expected.push_back(item);
      if (issued.kind == SINGLE) begin
        singles_o++;
      end
      if (issued.kind == DOUBLE) begin
        doubles_o++;
      end
    end

    if (rst_ni && out_valid) begin
      if (expected.size() == 0) begin
        fail("output without input");
      end else begin
        item = expected.pop_front();
        if (cycle - item.cycle != STAGES) begin
          fail($sformatf("latency %0d", cycle - item.cycle));
        end
        if (item.kind != DOUBLE && out_data !== item.data) begin
          fail($sformatf("data %h, expected %h", out_data, item.data));
        end
        if (out_sec !== (item.kind == SINGLE) || out_ded !== (item.kind == DOUBLE)) begin
          fail($sformatf("flags sec %b ded %b for %s", out_sec, out_ded, item.kind.name()));
        end
      end
    end

    if (expected.size() != 0 && cycle - expected[0].cycle > STAGES) begin
      fail("output missing");
      void'(expected.pop_front());
    end
  end

endmodule
