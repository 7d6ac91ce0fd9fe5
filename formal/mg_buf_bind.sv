// Frame store property binding

bind mg_buf mg_buf_props u_props (
    .clk_i           (clk_i),
    .rst_ni          (rst_ni),
    .init_q          (init_q),
    .init_free_q     (init_free_q),
    .init_free_done_q(init_free_done_q),
    .init_addr_q     (init_addr_q),
    .owner_q         (owner_q),
    .class_q         (class_q),
    .sending_q       (sending_q),
    .release_q       (release_q),
    .class_count_q   (class_count_q),
    .list_active_q   (u_free_list.active_q),
    .list_count_q    (u_free_list.count_q),
    .list_mem_q      (u_free_list.g_flops.mem_q),
    .list_rd_ptr_q   (u_free_list.g_flops.rd_ptr_q),
    .list_wr_ptr_q   (u_free_list.g_flops.wr_ptr_q),
    .list_push       (u_free_list.push),
    .list_push_id    (u_free_list.push_data_i),
    .xfer_req_ready_o(xfer_req_ready_o),
    .xfer_req_i      (xfer_req_i),
    .xfer_rsp_valid_o(xfer_rsp_valid_o),
    .xfer_rsp_o      (xfer_rsp_o)
);
