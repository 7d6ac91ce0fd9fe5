// Top-level testbench classes

package mg_top_pkg;
  import mg_pkg::mg_conv_t;
  import mg_pkg::PAYLOAD_BYTES_MAX;
  import mg_top_regs_pkg::*;

  // Clock count, advanced by the testbench
  longint unsigned cycle = 0;

  int unsigned errors = 0;
  int unsigned max_errors = 20;

  // A self-test sets this to count planted faults instead of failing on them
  bit expect_errors = 1'b0;
  int unsigned expected_seen = 0;

  function automatic void fail(string message);
    if (expect_errors) begin
      expected_seen++;
      $display("[%0d] caught: %s", cycle, message);
      return;
    end
    errors++;
    $error("[%0d] %s", cycle, message);
    if (errors >= max_errors) $fatal(1, "too many errors");
  endfunction

  function automatic bit has_text(string text, string part);
    for (int i = 0; i + part.len() <= text.len(); i++) begin
      if (text.substr(i, i + part.len() - 1) == part) return 1'b1;
    end
    return 1'b0;
  endfunction

  // Left-aligned text in a column
  function automatic string pad(string text, int unsigned width);
    string out = text;
    while (out.len() < width) out = {out, " "};
    return out;
  endfunction

  function automatic void note(string message);
    $display("[%0d] %s", cycle, message);
  endfunction

  `include "mg_top_frame.svh"
  `include "mg_top_memory.svh"
  `include "mg_top_axi_sub.svh"
  `include "mg_top_axil.svh"
  `include "mg_top_scoreboard.svh"
  `include "mg_top_host.svh"

endpackage
