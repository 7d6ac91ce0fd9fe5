// Frame store reference model

package mg_buf_model_pkg;
  import mg_pkg::*;

  typedef struct {
    mg_owner_e     owner;
    mg_buf_class_e bclass;
    int unsigned   len;
    bit            sending;
    bit            release_pending;
    mg_owner_e     fetch_from;
    bit            ded_reported;
  } buf_state_t;

  function automatic string owner_name(mg_owner_e owner);
    case (owner)
      OWN_FREE:        return "free";
      OWN_HOST_FILL:   return "host fill";
      OWN_SEQ_QUEUE:   return "SEQ queue";
      OWN_EXP_QUEUE:   return "EXP queue";
      OWN_HELD:        return "held";
      OWN_RX_ASSEMBLY: return "RX assembly";
      OWN_RX_DELIVERY: return "RX delivery";
      default:         return "fetch again";
    endcase
  endfunction

  function automatic string op_name(mg_buf_op_e op);
    case (op)
      BUF_OP_ALLOC:      return "alloc";
      BUF_OP_TRANSFER:   return "transfer";
      BUF_OP_SEND_BEGIN: return "send begin";
      default:           return "send end";
    endcase
  endfunction

  function automatic string describe_request(mg_buf_xfer_req_t request);
    return $sformatf(
        "%s buf %0d %s -> %s class %0d len %0d%s",
        op_name(
            request.op
        ),
        request.buf_id,
        owner_name(
            request.from_owner
        ),
        owner_name(
            request.to_owner
        ),
        request.bclass,
        request.len,
        request.set_len ? " (set)" : ""
    );
  endfunction

  function automatic int unsigned quota(mg_buf_class_e bclass);
    case (bclass)
      CLASS_SEQ: return BUFS_SEQ;
      CLASS_EXP: return BUFS_EXP;
      CLASS_RX:  return BUFS_RX;
      default:   return 0;
    endcase
  endfunction

  // Last word of a frame, the header being word 0
  function automatic int unsigned last_word(int unsigned len);
    return (len + 7) / 8;
  endfunction

  class buf_model;
    buf_state_t         bufs              [NUM_BUFS];
    int unsigned        free_list         [       $];
    int unsigned        class_count       [       3];
    logic        [63:0] words             [NUM_BUFS] [BUF_WORDS];
    bit                 corrupt           [NUM_BUFS] [BUF_WORDS];
    int unsigned        allocs_refused;
    int unsigned        transfers_refused;
    int unsigned        requests;

    function new();
      reset();
    endfunction

    // State after reset and initialization
    function void reset();
      free_list.delete();
      for (int unsigned index = 0; index < NUM_BUFS; index++) begin
        bufs[index] = '{
            owner: OWN_FREE,
            bclass: CLASS_SEQ,
            len: 0,
            sending: 0,
            release_pending: 0,
            fetch_from: OWN_FREE,
            ded_reported: 0
        };
        free_list.push_back(index);
        for (int unsigned word = 0; word < BUF_WORDS; word++) begin
          words[index][word]   = '0;
          corrupt[index][word] = 1'b0;
        end
      end
      class_count = '{0, 0, 0};
      allocs_refused = 0;
      transfers_refused = 0;
      requests = 0;
    endfunction

    function bit is_queued(int unsigned buf_id);
      return bufs[buf_id].owner inside {OWN_SEQ_QUEUE, OWN_EXP_QUEUE, OWN_HELD};
    endfunction

    // Buffers the scrub reads
    function bit scrubbed(int unsigned buf_id);
      return (is_queued(buf_id) || bufs[buf_id].owner == OWN_RX_DELIVERY) &&
          !bufs[buf_id].release_pending;
    endfunction

    // Whether the specification fixes the outcome of a request in this state
    function bit defined(mg_buf_xfer_req_t request);
      buf_state_t state;
      if (request.bclass == 2'd3 || (request.set_len && request.len > PAYLOAD_BYTES_MAX)) begin
        return 1'b0;
      end
      if (request.op == BUF_OP_ALLOC) return request.to_owner != OWN_REFETCH;
      if (request.buf_id >= NUM_BUFS) return 1'b0;
      state = bufs[request.buf_id];
      if (state.release_pending && state.owner != OWN_REFETCH) begin
        return request.op inside {BUF_OP_SEND_BEGIN, BUF_OP_SEND_END};
      end
      if (state.release_pending && request.op == BUF_OP_TRANSFER
          && request.to_owner == OWN_FREE && request.from_owner != OWN_REFETCH) begin
        return 1'b0;
      end
      if (request.op == BUF_OP_TRANSFER && request.to_owner == OWN_REFETCH
          && state.owner == OWN_REFETCH) begin
        return 1'b0;
      end
      return 1'b1;
    endfunction

    function void free_buffer(int unsigned buf_id);
      class_count[bufs[buf_id].bclass]--;
      bufs[buf_id].owner = OWN_FREE;
      bufs[buf_id].sending = 1'b0;
      bufs[buf_id].release_pending = 1'b0;
      bufs[buf_id].ded_reported = 1'b0;
      free_list.push_back(buf_id);
    endfunction

    function void set_owner(int unsigned buf_id, mg_owner_e owner);
      bufs[buf_id].ded_reported = 1'b0;
      bufs[buf_id].owner = owner;
    endfunction

    // Apply one request taken by the arbiter and return the answer it must get
    function mg_buf_xfer_rsp_t apply(mg_buf_xfer_req_t request);
      mg_buf_xfer_rsp_t response;
      int unsigned      buf_id;
      response = '0;
      requests++;
      buf_id = request.buf_id;

      case (request.op)
        BUF_OP_ALLOC: begin
          if (free_list.size() == 0 || class_count[request.bclass] >= quota(
                  request.bclass
              ) || request.to_owner == OWN_FREE) begin
            allocs_refused++;
            return response;
          end
          buf_id = free_list.pop_front();
          bufs[buf_id] = '{
              owner: request.to_owner,
              bclass: request.bclass,
              len: request.set_len ? request.len : 0,
              sending: 0,
              release_pending: 0,
              fetch_from: OWN_FREE,
              ded_reported: 0
          };
          class_count[request.bclass]++;
        end

        BUF_OP_TRANSFER: begin
          buf_state_t state = bufs[buf_id];
          bit         accept;
          accept = request.from_owner != OWN_FREE && state.owner != OWN_FREE;
          if (state.owner == OWN_REFETCH && request.to_owner == OWN_FREE
              && request.from_owner == state.fetch_from) begin
            accept = accept && !state.release_pending;
          end else begin
            accept = accept && state.owner == request.from_owner;
          end
          if (request.to_owner == OWN_REFETCH) accept = accept && !state.sending;
          if (!accept) begin
            transfers_refused++;
            return response;
          end
          if (request.set_len) bufs[buf_id].len = request.len;

          if (state.owner == OWN_REFETCH && request.to_owner == OWN_FREE
              && request.from_owner == state.fetch_from) begin
            bufs[buf_id].release_pending = 1'b1;
          end else if (state.owner == OWN_REFETCH && state.release_pending) begin
            free_buffer(buf_id);
          end else if (request.to_owner == OWN_FREE) begin
            if (state.sending) bufs[buf_id].release_pending = 1'b1;
            else free_buffer(buf_id);
          end else begin
            if (request.to_owner == OWN_REFETCH) bufs[buf_id].fetch_from = state.owner;
            set_owner(buf_id, request.to_owner);
          end
        end

        BUF_OP_SEND_BEGIN: begin
          buf_state_t state = bufs[buf_id];
          if (!(state.owner inside {OWN_SEQ_QUEUE, OWN_EXP_QUEUE, OWN_HELD}) || state.sending
              || state.release_pending || state.ded_reported) begin
            transfers_refused++;
            return response;
          end
          bufs[buf_id].sending = 1'b1;
        end

        default: begin
          if (!bufs[buf_id].sending) begin
            transfers_refused++;
            return response;
          end
          bufs[buf_id].sending = 1'b0;
          if (bufs[buf_id].release_pending) free_buffer(buf_id);
        end
      endcase

      response.ok = 1'b1;
      response.buf_id = mg_buf_id_t'(buf_id);
      response.len = mg_len_t'(bufs[buf_id].len);
      return response;
    endfunction

    // Owner whose side may write the buffer through a memory port
    function bit may_write(int unsigned port, int unsigned buf_id);
      mg_owner_e owner = bufs[buf_id].owner;
      if (port == MEM_HOST) return owner inside {OWN_HOST_FILL, OWN_REFETCH};
      if (port == MEM_CS_RX) return owner == OWN_RX_ASSEMBLY;
      return 1'b0;
    endfunction

    function void write(int unsigned buf_id, int unsigned word, logic [63:0] data);
      words[buf_id][word]   = data;
      corrupt[buf_id][word] = 1'b0;
    endfunction

    function int unsigned free_count();
      return free_list.size();
    endfunction
  endclass

endpackage
