// Design probes for the top-level tests

package mg_top_probe_pkg;

  localparam int unsigned NUM_CFG = 24;

  // Parts of the instance paths that select memories and voted registers
  localparam string DECODER_CODEWORDS = "u_ldd.u_cw.";
  localparam int unsigned DECODER_CODEWORD_DEPTH = 64;
  localparam int unsigned DECODER_CODEWORD_WIDTH = 256;
  localparam int unsigned DECODER_CODEWORD_BITS = 715;
  localparam string ARQ_UNIT = "u_arq";
  localparam string MAC_UNIT = "u_mac";

  // Configuration copies of one mg_host
  virtual class cfg_handle;
    string path;

    pure virtual function logic [31:0] shadow(int unsigned index);
    pure virtual function logic [31:0] live(int unsigned index);
    pure virtual function bit pending(int unsigned index);
    pure virtual function bit frame_active();

    // Kind 0 flips live bit, 1 shadow bit, 2 live parity, 3 shadow parity
    pure virtual function void upset(int unsigned kind, int unsigned index, int unsigned bit_index);
  endclass

  // One voted register
  virtual class tmr_handle;
    string path;
    int unsigned width;

    pure virtual function logic [63:0] copy(int unsigned index);
    pure virtual function bit mismatch();
    pure virtual task upset(int unsigned index, int unsigned bit_index);
  endclass

  // Memory macro wider than the 64 bits of the shared backdoor's peek and poke
  virtual class wide_handle;
    string path;
    pure virtual function void flip(int unsigned addr, int unsigned bit_index);
  endclass

  cfg_handle cfgs[$];
  tmr_handle voted[$];
  wide_handle wides[$];

  // The wide handle of the macro model that holds a backdoor instance
  function automatic wide_handle find_wide(string backdoor_path);
    string parent = backdoor_path;
    for (int i = backdoor_path.len() - 1; i >= 0; i--) begin
      if (backdoor_path[i] == ".") begin
        parent = backdoor_path.substr(0, i - 1);
        break;
      end
    end
    foreach (wides[i]) if (wides[i].path == {parent, ".u_wide_probe"}) return wides[i];
    return null;
  endfunction

  function automatic bit has_part(string text, string part);
    for (int i = 0; i + part.len() <= text.len(); i++) begin
      if (text.substr(i, i + part.len() - 1) == part) return 1'b1;
    end
    return 1'b0;
  endfunction

  // Handles of one modem instance, by its path in the testbench
  function automatic cfg_handle find_cfg(string modem);
    foreach (cfgs[i]) if (has_part(cfgs[i].path, modem)) return cfgs[i];
    return null;
  endfunction

  // Returned, not passed by reference, because Verilator refuses a reference
  // argument in a function that reads a package variable
  typedef tmr_handle tmr_list[$];

  function automatic tmr_list find_voted(string modem, string unit);
    tmr_list found;
    foreach (voted[i]) begin
      if (has_part(voted[i].path, modem) && has_part(voted[i].path, unit)) found.push_back(voted[i]);
    end
    return found;
  endfunction

endpackage

// Bound into mg_host; names from the host chapter, section Backdoor
module mg_top_cfg_probe;
  import mg_top_probe_pkg::*;

  logic [31:0] shadow_value[NUM_CFG];
  logic [31:0] live_value[NUM_CFG];
  bit pending_value[NUM_CFG];
  bit frame_active_value;

  assign frame_active_value = u_cfg.frame_active_i;

  int unsigned request_kind;
  int unsigned request_index;
  int unsigned request_bit;
  event request;

  for (genvar i = 0; i < NUM_CFG; i++) begin : g_tap
    logic [31:0] forced;
    logic forced_bit;

    assign shadow_value[i] = u_cfg.g_reg[i].shadow_q;
    assign live_value[i] = u_cfg.g_reg[i].live_q;
    assign pending_value[i] = u_cfg.g_reg[i].pending_q;

    // Force and release in one step, so the variable keeps the upset value
    always @(request) begin
      if (request_index == i) begin
        case (request_kind)
          0: begin
            forced = u_cfg.g_reg[i].live_q ^ (32'h1 << request_bit);
            force u_cfg.g_reg[i].live_q = forced;
            release u_cfg.g_reg[i].live_q;
          end
          1: begin
            forced = u_cfg.g_reg[i].shadow_q ^ (32'h1 << request_bit);
            force u_cfg.g_reg[i].shadow_q = forced;
            release u_cfg.g_reg[i].shadow_q;
          end
          2: begin
            forced_bit = !u_cfg.g_reg[i].live_par_q;
            force u_cfg.g_reg[i].live_par_q = forced_bit;
            release u_cfg.g_reg[i].live_par_q;
          end
          default: begin
            forced_bit = !u_cfg.g_reg[i].shadow_par_q;
            force u_cfg.g_reg[i].shadow_par_q = forced_bit;
            release u_cfg.g_reg[i].shadow_par_q;
          end
        endcase
      end
    end
  end

  class access extends cfg_handle;
    function logic [31:0] shadow(int unsigned index);
      return shadow_value[index];
    endfunction

    function logic [31:0] live(int unsigned index);
      return live_value[index];
    endfunction

    function bit pending(int unsigned index);
      return pending_value[index];
    endfunction

    function bit frame_active();
      return frame_active_value;
    endfunction

    function void upset(int unsigned kind, int unsigned index, int unsigned bit_index);
      request_kind = kind;
      request_index = index;
      request_bit = bit_index;
      ->request;
    endfunction
  endclass

  initial begin
    static access handle = new();
    handle.path = $sformatf("%m");
    cfgs.push_back(handle);
  end
endmodule

// Bound into mg_tmr_reg; an upset flips a copy for the clock after the next rising edge
module mg_top_tmr_probe #(
    parameter int unsigned WIDTH = 8
) (
    input logic             clk_i,
    input logic [WIDTH-1:0] copy0_i,
    input logic [WIDTH-1:0] copy1_i,
    input logic [WIDTH-1:0] copy2_i,
    input logic             mismatch_i
);
  import mg_top_probe_pkg::*;

  class access extends tmr_handle;
    function logic [63:0] copy(int unsigned index);
      case (index)
        0: return 64'(copy0_i);
        1: return 64'(copy1_i);
        default: return 64'(copy2_i);
      endcase
    endfunction

    function bit mismatch();
      return mismatch_i;
    endfunction

    task upset(int unsigned index, int unsigned bit_index);
      string copy_path = $sformatf("%s.g_copy[%0d].u_copy.u_upset", register_path, index);
      if (!mg_tmr_upset_pkg::injectors.exists(copy_path)) $fatal(1, "no upset injector at %s", copy_path);
      @(negedge clk_i);
      mg_tmr_upset_pkg::injectors[copy_path].arm_bit(bit_index);
      @(negedge clk_i);
    endtask
  endclass

  // Path of the voted register that holds this probe
  string register_path;

  initial begin
    string probe_path = $sformatf("%m");
    register_path = probe_path;
    for (int i = probe_path.len() - 1; i >= 0; i--) begin
      if (probe_path[i] == ".") begin
        register_path = probe_path.substr(0, i - 1);
        break;
      end
    end
  end

  initial begin
    static access handle = new();
    handle.path = $sformatf("%m");
    handle.width = WIDTH;
    voted.push_back(handle);
  end
endmodule

// Bound into every macro model; registers only those wider than 64 bits
module mg_top_wide_probe #(
    parameter int unsigned DEPTH = 64,
    parameter int unsigned WIDTH = 32
) (
    ref logic [WIDTH-1:0] mem[DEPTH]
);
  import mg_top_probe_pkg::*;

  class access extends wide_handle;
    function void flip(int unsigned addr, int unsigned bit_index);
      mem[addr][bit_index] = ~mem[addr][bit_index];
    endfunction
  endclass

  initial begin
    if (WIDTH > 64) begin
      static access handle = new();
      handle.path = $sformatf("%m");
      wides.push_back(handle);
    end
  end
endmodule

bind mg_host mg_top_cfg_probe u_cfg_probe ();

bind mg_fakeram_model mg_top_wide_probe #(
    .DEPTH(DEPTH),
    .WIDTH(WIDTH)
) u_wide_probe (
    .mem(mem)
);

bind mg_tmr_reg mg_top_tmr_probe #(
    .WIDTH(WIDTH)
) u_tmr_probe (
    .clk_i     (clk_i),
    .copy0_i   (copy_value[0]),
    .copy1_i   (copy_value[1]),
    .copy2_i   (copy_value[2]),
    .mismatch_i(mismatch_o)
);
