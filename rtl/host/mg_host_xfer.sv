// Ownership requests to the frame store

`include "mg_assert.svh"

module mg_host_xfer
  import mg_pkg::*;
#(
    parameter int unsigned CLIENTS = 3
) (
    input  logic                           clk_i,
    input  logic                           rst_ni,
    input  logic                           active_i,
    // clients, lowest index first
    input  logic             [CLIENTS-1:0] req_valid_i,
    input  mg_buf_xfer_req_t [CLIENTS-1:0] req_i,
    output logic             [CLIENTS-1:0] req_grant_o,
    output logic             [CLIENTS-1:0] rsp_valid_o,
    output mg_buf_xfer_rsp_t               rsp_o,
    // frame store port
    output logic                           xfer_req_valid_o,
    input  logic                           xfer_req_ready_i,
    output mg_buf_xfer_req_t               xfer_req_o,
    input  logic                           xfer_rsp_valid_i,
    input  mg_buf_xfer_rsp_t               xfer_rsp_i
);

  localparam int unsigned CLIENT_W = (CLIENTS > 1) ? $clog2(CLIENTS) : 1;

  typedef enum logic [1:0] {
    XFER_IDLE,
    XFER_REQ,
    XFER_WAIT
  } mg_xfer_state_e;

  mg_xfer_state_e                  state_q;
  mg_buf_xfer_req_t                req_q;
  logic             [CLIENT_W-1:0] owner_q;
  logic             [ CLIENTS-1:0] pick;

  // Fixed priority, one request at a time
  always_comb begin
    pick = '0;
    for (int unsigned client = 0; client < CLIENTS; client++) begin
      if (pick == '0 && req_valid_i[client]) begin
        pick[client] = 1'b1;
      end
    end
  end

  assign req_grant_o = (state_q == XFER_IDLE && active_i) ? pick : '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= XFER_IDLE;
      req_q   <= '0;
      owner_q <= '0;
    end else begin
      unique case (state_q)
        XFER_IDLE: begin
          if (|req_grant_o) begin
            state_q <= XFER_REQ;
            for (int unsigned client = 0; client < CLIENTS; client++) begin
              if (pick[client]) begin
                req_q   <= req_i[client];
                owner_q <= CLIENT_W'(client);
              end
            end
          end
        end
        XFER_REQ: begin
          if (xfer_req_ready_i) begin
            state_q <= XFER_WAIT;
          end
        end
        XFER_WAIT: begin
          if (xfer_rsp_valid_i) begin
            state_q <= XFER_IDLE;
          end
        end
        default: state_q <= XFER_IDLE;
      endcase
    end
  end

  assign xfer_req_valid_o = state_q == XFER_REQ;
  assign xfer_req_o = req_q;

  always_comb begin
    rsp_valid_o = '0;
    if (state_q == XFER_WAIT && xfer_rsp_valid_i) begin
      rsp_valid_o[owner_q] = 1'b1;
    end
  end

  assign rsp_o = xfer_rsp_i;

  `MG_ASSERT(req_stable, xfer_req_valid_o && !xfer_req_ready_i |=> xfer_req_valid_o && $stable
                         (xfer_req_o), clk_i, rst_ni)
  `MG_ASSERT_NEVER(rsp_without_req, xfer_rsp_valid_i && state_q != XFER_WAIT, clk_i, rst_ni)

endmodule
