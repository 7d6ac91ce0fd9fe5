// Macro model backdoor

package mg_macro_backdoor_pkg;

  typedef struct {
    longint unsigned cycle;
    int unsigned     addr;
    bit              write;
  } macro_access_t;

  virtual class macro_handle;
    string         path;
    int unsigned   depth;
    int unsigned   width;
    bit            record_accesses;
    macro_access_t accesses        [$];

    pure virtual function logic [63:0] peek(int unsigned addr);
    pure virtual function void poke(int unsigned addr, logic [63:0] value);

    function void flip(int unsigned addr, int unsigned bit_index);
      poke(addr, peek(addr) ^ (64'd1 << bit_index));
    endfunction

    function void randomize_contents();
      for (int unsigned addr = 0; addr < depth; addr++) begin
        poke(addr, {$urandom, $urandom});
      end
    endfunction
  endclass

  macro_handle macros[$];

  // Return the macros of one shape, in the order they registered
  function automatic void find_macros(int unsigned depth, int unsigned width,
                                      ref macro_handle found[$]);
    found.delete();
    foreach (macros[index]) begin
      if (macros[index].depth == depth && macros[index].width == width) begin
        found.push_back(macros[index]);
      end
    end
  endfunction

endpackage

module mg_macro_backdoor #(
    parameter  int unsigned DEPTH  = 64,
    parameter  int unsigned WIDTH  = 32,
    localparam int unsigned ADDR_W = $clog2(DEPTH)
) (
    input logic              clk,
    input logic              ce_in,
    input logic              we_in,
    input logic [ADDR_W-1:0] addr_in,
    ref   logic [ WIDTH-1:0] mem    [DEPTH]
);
  import mg_macro_backdoor_pkg::*;

  class access extends macro_handle;
    function logic [63:0] peek(int unsigned addr);
      return 64'(mem[addr]);
    endfunction

    function void poke(int unsigned addr, logic [63:0] value);
      mem[addr] = WIDTH'(value);
    endfunction
  endclass

  access           handle;
  longint unsigned cycle = 0;

  initial begin
    handle = new();
    handle.path = $sformatf("%m");
    handle.depth = DEPTH;
    handle.width = WIDTH;
    macros.push_back(handle);
  end

  // Log accesses while a test asks for them
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (handle.record_accesses && ce_in) begin
      handle.accesses.push_back('{cycle: cycle, addr: addr_in, write: we_in});
    end
  end

endmodule

bind mg_fakeram_model mg_macro_backdoor #(
    .DEPTH(DEPTH),
    .WIDTH(WIDTH)
) u_backdoor (
    .clk    (clk),
    .ce_in  (ce_in),
    .we_in  (we_in),
    .addr_in(addr_in),
    .mem    (mem)
);
