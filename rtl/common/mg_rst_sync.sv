// Reset synchronizer

`include "mg_assert.svh"

module mg_rst_sync #(
    parameter int unsigned STAGES = 2
) (
    input  logic clk_i,
    input  logic rst_ni,
    output logic rst_no
);

  `MG_ASSERT_INIT(stages_legal, STAGES inside {2, 3})

  (* async_reg *) logic [STAGES-1:0] sync_q;

  // Assert at once, release after STAGES clock edges
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sync_q <= '0;
    end else begin
      sync_q <= {sync_q[STAGES-2:0], 1'b1};
    end
  end

  assign rst_no = sync_q[STAGES-1];

  `MG_ASSERT_KNOWN(rst_known, rst_no, clk_i, rst_ni)

endmodule
