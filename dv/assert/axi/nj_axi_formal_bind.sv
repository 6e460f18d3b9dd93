// nj_axi_formal_bind: attaches the proved properties of the AXI-to-TCDM adapter's response
// credits and subordinate handshakes (nj_axi_to_tcdm_formal_props, each next AR and AW
// tracked) and the lemmas of their inductive proof (nj_axi_to_tcdm_formal_lemmas) to every
// nj_axi_to_tcdm; those of the interconnect (nj_axi_interconnect_formal_props, each next B
// and R beat tracked) to every nj_axi_interconnect and those of its error subordinate
// (nj_axi_err_sub_formal_props) to every nj_axi_err_sub; and those of the CDC bridge's
// faces (nj_axi_cdc_bridge_formal_props) to every nj_axi_cdc_bridge (its channels' crossing
// properties are bound to each nj_cdc_fifo by nj_common_formal_bind).
module nj_axi_formal_bind;

  bind nj_axi_cdc_bridge nj_axi_cdc_bridge_formal_props u_formal_props (
      .src_clk_i (src_clk_i),
      .src_rst_ni(src_rst_ni),
      .src_req_i (src_req_i),
      .src_rsp_i (src_rsp_o),
      .dst_clk_i (dst_clk_i),
      .dst_rst_ni(dst_rst_ni),
      .dst_req_i (dst_req_o),
      .dst_rsp_i (dst_rsp_i)
  );

  bind nj_axi_to_tcdm nj_axi_to_tcdm_formal_props #(
      .RDepth   (RDepth),
      .BDepth   (BDepth),
      .RCntWidth(RCntWidth),
      .BCntWidth(BCntWidth)
  ) u_formal_props (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .axi_req_i     (axi_req_i),
      .axi_rsp_i     (axi_rsp_o),
      .track_i        (1'b1),
      .r_credit_i     (r_credit_q),
      .b_credit_i     (b_credit_q),
      .rd_beat_valid_i(rd_beat_valid),
      .rd_beat_take_i (rd_beat_ready),
      .rd_beat_id_i   (rd_beat_id),
      .rd_beat_last_i (rd_beat_last),
      .wr_beat_valid_i(wr_beat_valid),
      .wr_beat_take_i (wr_beat_ready),
      .wr_beat_id_i   (wr_beat_id),
      .wr_beat_last_i (wr_beat_last),
      .r_push_i      (r_push),
      .b_push_i      (b_push)
  );

  bind nj_axi_to_tcdm nj_axi_to_tcdm_formal_lemmas #(
      .Depth(RDepth)
  ) u_formal_lemmas (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .enable_i   (1'b1),
      .r_count_i  (u_r_fifo.count_q),
      .r_rd_ptr_i (u_r_fifo.rd_ptr_q),
      .r_wr_ptr_i (u_r_fifo.wr_ptr_q),
      .r_mem_i    (u_r_fifo.mem_q),
      .b_count_i  (u_b_fifo.count_q),
      .b_rd_ptr_i (u_b_fifo.rd_ptr_q),
      .b_wr_ptr_i (u_b_fifo.wr_ptr_q),
      .b_mem_i    (u_b_fifo.mem_q),
      .tag_valid_i({
        u_req_slice.skid_valid_q,
        u_req_slice.out_valid_q,
        tag_valid_s1_q,
        tag_valid_s2_q
      }),
      .tag_write_i({
        u_req_slice.skid_data_q.tag.write,
        u_req_slice.out_data_q.tag.write,
        tag_s1_q.write,
        tag_s2_q.write
      }),
      .tag_last_i ({
        u_req_slice.skid_data_q.tag.last,
        u_req_slice.out_data_q.tag.last,
        tag_s1_q.last,
        tag_s2_q.last
      }),
      .tag_id_i   ('{
        tag_s2_q.id,
        tag_s1_q.id,
        u_req_slice.out_data_q.tag.id,
        u_req_slice.skid_data_q.tag.id
      }),
      .r_level_i  (u_formal_props.r_level_q),
      .r_flight_i (u_formal_props.r_flight_q),
      .b_level_i  (u_formal_props.b_level_q),
      .b_flight_i (u_formal_props.b_flight_q),
      .tr_valid_i (u_formal_props.tr_q),
      .tr_ahead_i (u_formal_props.tr_ahead_q),
      .tr_id_i    (u_formal_props.tr_id_q),
      .tr_last_i  (u_formal_props.tr_last_q),
      .tb_valid_i (u_formal_props.tb_q),
      .tb_ahead_i (u_formal_props.tb_ahead_q),
      .tb_id_i    (u_formal_props.tb_id_q)
  );

  bind nj_axi_interconnect nj_axi_interconnect_formal_props #(
      .ProofGroup (0),
      .ClusterBase(Cfg.ClusterBase),
      .NumMgr     (NumMgr),
      .NumSubInt  (NumSubInt),
      .TxnCntWidth(TxnCntWidth),
      .SubIdxWidth(SubIdxWidth),
      .MgrIdxWidth(MgrIdxWidth)
  ) u_formal_props (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .track_i(1'b1),
      .mgr_req_i(mgr_req_i),
      .mgr_rsp_i(mgr_rsp_o),
      .sub_req_i(int_sub_req),
      .sub_rsp_i(int_sub_rsp),
      .wr_cnt_i(wr_cnt_q),
      .rd_cnt_i(rd_cnt_q),
      .wr_sub_i(wr_sub_q),
      .rd_sub_i(rd_sub_q),
      .aw_accept_i(aw_accept),
      .aw_gnt_i(aw_gnt),
      .ar_accept_i(ar_accept),
      .ar_gnt_i(ar_gnt),
      .mgr_aw_i(mgr_aw),
      .b_take_i(u_rsp_mux.b_accept),
      .b_take_sub_i({
        u_rsp_mux.gen_mgr[2].b_gnt_idx,
        u_rsp_mux.gen_mgr[1].b_gnt_idx,
        u_rsp_mux.gen_mgr[0].b_gnt_idx
      }),
      .r_take_i(u_rsp_mux.r_accept),
      .r_take_sub_i({
        u_rsp_mux.gen_mgr[2].r_gnt_idx,
        u_rsp_mux.gen_mgr[1].r_gnt_idx,
        u_rsp_mux.gen_mgr[0].r_gnt_idx
      }),
      .aw_in_v_i({
        {gen_mgr[2].u_aw_in.skid_valid_q, gen_mgr[2].u_aw_in.out_valid_q},
        {gen_mgr[1].u_aw_in.skid_valid_q, gen_mgr[1].u_aw_in.out_valid_q},
        {gen_mgr[0].u_aw_in.skid_valid_q, gen_mgr[0].u_aw_in.out_valid_q}
      }),
      .ar_in_v_i({
        {gen_mgr[2].u_ar_in.skid_valid_q, gen_mgr[2].u_ar_in.out_valid_q},
        {gen_mgr[1].u_ar_in.skid_valid_q, gen_mgr[1].u_ar_in.out_valid_q},
        {gen_mgr[0].u_ar_in.skid_valid_q, gen_mgr[0].u_ar_in.out_valid_q}
      }),
      .aw_out_v_i({
        {gen_sub[4].u_aw_out.skid_valid_q, gen_sub[4].u_aw_out.out_valid_q},
        {gen_sub[3].u_aw_out.skid_valid_q, gen_sub[3].u_aw_out.out_valid_q},
        {gen_sub[2].u_aw_out.skid_valid_q, gen_sub[2].u_aw_out.out_valid_q},
        {gen_sub[1].u_aw_out.skid_valid_q, gen_sub[1].u_aw_out.out_valid_q},
        {gen_sub[0].u_aw_out.skid_valid_q, gen_sub[0].u_aw_out.out_valid_q}
      }),
      .aw_out_m_i({
        {gen_sub[4].u_aw_out.skid_data_q.id[7:5], gen_sub[4].u_aw_out.out_data_q.id[7:5]},
        {gen_sub[3].u_aw_out.skid_data_q.id[7:5], gen_sub[3].u_aw_out.out_data_q.id[7:5]},
        {gen_sub[2].u_aw_out.skid_data_q.id[7:5], gen_sub[2].u_aw_out.out_data_q.id[7:5]},
        {gen_sub[1].u_aw_out.skid_data_q.id[7:5], gen_sub[1].u_aw_out.out_data_q.id[7:5]},
        {gen_sub[0].u_aw_out.skid_data_q.id[7:5], gen_sub[0].u_aw_out.out_data_q.id[7:5]}
      }),
      .aw_skid_i({
        gen_sub[4].u_aw_out.skid_data_q,
        gen_sub[3].u_aw_out.skid_data_q,
        gen_sub[2].u_aw_out.skid_data_q,
        gen_sub[1].u_aw_out.skid_data_q,
        gen_sub[0].u_aw_out.skid_data_q
      }),
      .ar_out_v_i({
        {gen_sub[4].u_ar_out.skid_valid_q, gen_sub[4].u_ar_out.out_valid_q},
        {gen_sub[3].u_ar_out.skid_valid_q, gen_sub[3].u_ar_out.out_valid_q},
        {gen_sub[2].u_ar_out.skid_valid_q, gen_sub[2].u_ar_out.out_valid_q},
        {gen_sub[1].u_ar_out.skid_valid_q, gen_sub[1].u_ar_out.out_valid_q},
        {gen_sub[0].u_ar_out.skid_valid_q, gen_sub[0].u_ar_out.out_valid_q}
      }),
      .ar_out_m_i({
        {gen_sub[4].u_ar_out.skid_data_q.id[7:5], gen_sub[4].u_ar_out.out_data_q.id[7:5]},
        {gen_sub[3].u_ar_out.skid_data_q.id[7:5], gen_sub[3].u_ar_out.out_data_q.id[7:5]},
        {gen_sub[2].u_ar_out.skid_data_q.id[7:5], gen_sub[2].u_ar_out.out_data_q.id[7:5]},
        {gen_sub[1].u_ar_out.skid_data_q.id[7:5], gen_sub[1].u_ar_out.out_data_q.id[7:5]},
        {gen_sub[0].u_ar_out.skid_data_q.id[7:5], gen_sub[0].u_ar_out.out_data_q.id[7:5]}
      }),
      .ar_skid_i({
        gen_sub[4].u_ar_out.skid_data_q,
        gen_sub[3].u_ar_out.skid_data_q,
        gen_sub[2].u_ar_out.skid_data_q,
        gen_sub[1].u_ar_out.skid_data_q,
        gen_sub[0].u_ar_out.skid_data_q
      }),
      .b_in_v_i({
        {u_rsp_mux.gen_sub[4].u_b_in.skid_valid_q, u_rsp_mux.gen_sub[4].u_b_in.out_valid_q},
        {u_rsp_mux.gen_sub[3].u_b_in.skid_valid_q, u_rsp_mux.gen_sub[3].u_b_in.out_valid_q},
        {u_rsp_mux.gen_sub[2].u_b_in.skid_valid_q, u_rsp_mux.gen_sub[2].u_b_in.out_valid_q},
        {u_rsp_mux.gen_sub[1].u_b_in.skid_valid_q, u_rsp_mux.gen_sub[1].u_b_in.out_valid_q},
        {u_rsp_mux.gen_sub[0].u_b_in.skid_valid_q, u_rsp_mux.gen_sub[0].u_b_in.out_valid_q}
      }),
      .b_in_m_i({
        {u_rsp_mux.gen_sub[4].u_b_in.skid_data_q.id[7:5],
         u_rsp_mux.gen_sub[4].u_b_in.out_data_q.id[7:5]},
        {u_rsp_mux.gen_sub[3].u_b_in.skid_data_q.id[7:5],
         u_rsp_mux.gen_sub[3].u_b_in.out_data_q.id[7:5]},
        {u_rsp_mux.gen_sub[2].u_b_in.skid_data_q.id[7:5],
         u_rsp_mux.gen_sub[2].u_b_in.out_data_q.id[7:5]},
        {u_rsp_mux.gen_sub[1].u_b_in.skid_data_q.id[7:5],
         u_rsp_mux.gen_sub[1].u_b_in.out_data_q.id[7:5]},
        {u_rsp_mux.gen_sub[0].u_b_in.skid_data_q.id[7:5],
         u_rsp_mux.gen_sub[0].u_b_in.out_data_q.id[7:5]}
      }),
      .r_in_v_i({
        {u_rsp_mux.gen_sub[4].u_r_in.skid_valid_q, u_rsp_mux.gen_sub[4].u_r_in.out_valid_q},
        {u_rsp_mux.gen_sub[3].u_r_in.skid_valid_q, u_rsp_mux.gen_sub[3].u_r_in.out_valid_q},
        {u_rsp_mux.gen_sub[2].u_r_in.skid_valid_q, u_rsp_mux.gen_sub[2].u_r_in.out_valid_q},
        {u_rsp_mux.gen_sub[1].u_r_in.skid_valid_q, u_rsp_mux.gen_sub[1].u_r_in.out_valid_q},
        {u_rsp_mux.gen_sub[0].u_r_in.skid_valid_q, u_rsp_mux.gen_sub[0].u_r_in.out_valid_q}
      }),
      .r_in_m_i({
        {u_rsp_mux.gen_sub[4].u_r_in.skid_data_q.id[7:5],
         u_rsp_mux.gen_sub[4].u_r_in.out_data_q.id[7:5]},
        {u_rsp_mux.gen_sub[3].u_r_in.skid_data_q.id[7:5],
         u_rsp_mux.gen_sub[3].u_r_in.out_data_q.id[7:5]},
        {u_rsp_mux.gen_sub[2].u_r_in.skid_data_q.id[7:5],
         u_rsp_mux.gen_sub[2].u_r_in.out_data_q.id[7:5]},
        {u_rsp_mux.gen_sub[1].u_r_in.skid_data_q.id[7:5],
         u_rsp_mux.gen_sub[1].u_r_in.out_data_q.id[7:5]},
        {u_rsp_mux.gen_sub[0].u_r_in.skid_data_q.id[7:5],
         u_rsp_mux.gen_sub[0].u_r_in.out_data_q.id[7:5]}
      }),
      .r_in_l_i({
        {u_rsp_mux.gen_sub[4].u_r_in.skid_data_q.last, u_rsp_mux.gen_sub[4].u_r_in.out_data_q.last},
        {u_rsp_mux.gen_sub[3].u_r_in.skid_data_q.last, u_rsp_mux.gen_sub[3].u_r_in.out_data_q.last},
        {u_rsp_mux.gen_sub[2].u_r_in.skid_data_q.last, u_rsp_mux.gen_sub[2].u_r_in.out_data_q.last},
        {u_rsp_mux.gen_sub[1].u_r_in.skid_data_q.last, u_rsp_mux.gen_sub[1].u_r_in.out_data_q.last},
        {u_rsp_mux.gen_sub[0].u_r_in.skid_data_q.last, u_rsp_mux.gen_sub[0].u_r_in.out_data_q.last}
      }),
      .b_out_v_i({
        {u_rsp_mux.gen_mgr[2].u_b_out.skid_valid_q, u_rsp_mux.gen_mgr[2].u_b_out.out_valid_q},
        {u_rsp_mux.gen_mgr[1].u_b_out.skid_valid_q, u_rsp_mux.gen_mgr[1].u_b_out.out_valid_q},
        {u_rsp_mux.gen_mgr[0].u_b_out.skid_valid_q, u_rsp_mux.gen_mgr[0].u_b_out.out_valid_q}
      }),
      .r_out_v_i({
        {u_rsp_mux.gen_mgr[2].u_r_out.skid_valid_q, u_rsp_mux.gen_mgr[2].u_r_out.out_valid_q},
        {u_rsp_mux.gen_mgr[1].u_r_out.skid_valid_q, u_rsp_mux.gen_mgr[1].u_r_out.out_valid_q},
        {u_rsp_mux.gen_mgr[0].u_r_out.skid_valid_q, u_rsp_mux.gen_mgr[0].u_r_out.out_valid_q}
      }),
      .r_out_l_i({
        {u_rsp_mux.gen_mgr[2].u_r_out.skid_data_q.last,
         u_rsp_mux.gen_mgr[2].u_r_out.out_data_q.last},
        {u_rsp_mux.gen_mgr[1].u_r_out.skid_data_q.last,
         u_rsp_mux.gen_mgr[1].u_r_out.out_data_q.last},
        {u_rsp_mux.gen_mgr[0].u_r_out.skid_data_q.last,
         u_rsp_mux.gen_mgr[0].u_r_out.out_data_q.last}
      }),
      .b_in_d_i({
        {u_rsp_mux.gen_sub[4].u_b_in.skid_data_q, u_rsp_mux.gen_sub[4].u_b_in.out_data_q},
        {u_rsp_mux.gen_sub[3].u_b_in.skid_data_q, u_rsp_mux.gen_sub[3].u_b_in.out_data_q},
        {u_rsp_mux.gen_sub[2].u_b_in.skid_data_q, u_rsp_mux.gen_sub[2].u_b_in.out_data_q},
        {u_rsp_mux.gen_sub[1].u_b_in.skid_data_q, u_rsp_mux.gen_sub[1].u_b_in.out_data_q},
        {u_rsp_mux.gen_sub[0].u_b_in.skid_data_q, u_rsp_mux.gen_sub[0].u_b_in.out_data_q}
      }),
      .r_in_d_i({
        {u_rsp_mux.gen_sub[4].u_r_in.skid_data_q, u_rsp_mux.gen_sub[4].u_r_in.out_data_q},
        {u_rsp_mux.gen_sub[3].u_r_in.skid_data_q, u_rsp_mux.gen_sub[3].u_r_in.out_data_q},
        {u_rsp_mux.gen_sub[2].u_r_in.skid_data_q, u_rsp_mux.gen_sub[2].u_r_in.out_data_q},
        {u_rsp_mux.gen_sub[1].u_r_in.skid_data_q, u_rsp_mux.gen_sub[1].u_r_in.out_data_q},
        {u_rsp_mux.gen_sub[0].u_r_in.skid_data_q, u_rsp_mux.gen_sub[0].u_r_in.out_data_q}
      }),
      .b_out_d_i({
        {u_rsp_mux.gen_mgr[2].u_b_out.skid_data_q, u_rsp_mux.gen_mgr[2].u_b_out.out_data_q},
        {u_rsp_mux.gen_mgr[1].u_b_out.skid_data_q, u_rsp_mux.gen_mgr[1].u_b_out.out_data_q},
        {u_rsp_mux.gen_mgr[0].u_b_out.skid_data_q, u_rsp_mux.gen_mgr[0].u_b_out.out_data_q}
      }),
      .r_out_d_i({
        {u_rsp_mux.gen_mgr[2].u_r_out.skid_data_q, u_rsp_mux.gen_mgr[2].u_r_out.out_data_q},
        {u_rsp_mux.gen_mgr[1].u_r_out.skid_data_q, u_rsp_mux.gen_mgr[1].u_r_out.out_data_q},
        {u_rsp_mux.gen_mgr[0].u_r_out.skid_data_q, u_rsp_mux.gen_mgr[0].u_r_out.out_data_q}
      }),
      .r_lock_i({
        u_rsp_mux.gen_mgr[2].r_lock_q,
        u_rsp_mux.gen_mgr[1].r_lock_q,
        u_rsp_mux.gen_mgr[0].r_lock_q
      }),
      .r_lock_sub_i({
        u_rsp_mux.gen_mgr[2].r_lock_idx_q,
        u_rsp_mux.gen_mgr[1].r_lock_idx_q,
        u_rsp_mux.gen_mgr[0].r_lock_idx_q
      }),
      .w_fire_i(sub_w_fire),
      .w_last_i({mgr_w[2].last, mgr_w[1].last, mgr_w[0].last}),
      .w_route_mgr_i(wroute_mgr),
      .route_cnt_i({
        gen_sub[4].u_wroute.count_q,
        gen_sub[3].u_wroute.count_q,
        gen_sub[2].u_wroute.count_q,
        gen_sub[1].u_wroute.count_q,
        gen_sub[0].u_wroute.count_q
      }),
      .route_rd_i({
        gen_sub[4].u_wroute.rd_ptr_q,
        gen_sub[3].u_wroute.rd_ptr_q,
        gen_sub[2].u_wroute.rd_ptr_q,
        gen_sub[1].u_wroute.rd_ptr_q,
        gen_sub[0].u_wroute.rd_ptr_q
      }),
      .route_wr_i({
        gen_sub[4].u_wroute.wr_ptr_q,
        gen_sub[3].u_wroute.wr_ptr_q,
        gen_sub[2].u_wroute.wr_ptr_q,
        gen_sub[1].u_wroute.wr_ptr_q,
        gen_sub[0].u_wroute.wr_ptr_q
      }),
      .route_mem_i({
        {
          gen_sub[4].u_wroute.mem_q[7],
          gen_sub[4].u_wroute.mem_q[6],
          gen_sub[4].u_wroute.mem_q[5],
          gen_sub[4].u_wroute.mem_q[4],
          gen_sub[4].u_wroute.mem_q[3],
          gen_sub[4].u_wroute.mem_q[2],
          gen_sub[4].u_wroute.mem_q[1],
          gen_sub[4].u_wroute.mem_q[0]
        },
        {
          gen_sub[3].u_wroute.mem_q[7],
          gen_sub[3].u_wroute.mem_q[6],
          gen_sub[3].u_wroute.mem_q[5],
          gen_sub[3].u_wroute.mem_q[4],
          gen_sub[3].u_wroute.mem_q[3],
          gen_sub[3].u_wroute.mem_q[2],
          gen_sub[3].u_wroute.mem_q[1],
          gen_sub[3].u_wroute.mem_q[0]
        },
        {
          gen_sub[2].u_wroute.mem_q[7],
          gen_sub[2].u_wroute.mem_q[6],
          gen_sub[2].u_wroute.mem_q[5],
          gen_sub[2].u_wroute.mem_q[4],
          gen_sub[2].u_wroute.mem_q[3],
          gen_sub[2].u_wroute.mem_q[2],
          gen_sub[2].u_wroute.mem_q[1],
          gen_sub[2].u_wroute.mem_q[0]
        },
        {
          gen_sub[1].u_wroute.mem_q[7],
          gen_sub[1].u_wroute.mem_q[6],
          gen_sub[1].u_wroute.mem_q[5],
          gen_sub[1].u_wroute.mem_q[4],
          gen_sub[1].u_wroute.mem_q[3],
          gen_sub[1].u_wroute.mem_q[2],
          gen_sub[1].u_wroute.mem_q[1],
          gen_sub[1].u_wroute.mem_q[0]
        },
        {
          gen_sub[0].u_wroute.mem_q[7],
          gen_sub[0].u_wroute.mem_q[6],
          gen_sub[0].u_wroute.mem_q[5],
          gen_sub[0].u_wroute.mem_q[4],
          gen_sub[0].u_wroute.mem_q[3],
          gen_sub[0].u_wroute.mem_q[2],
          gen_sub[0].u_wroute.mem_q[1],
          gen_sub[0].u_wroute.mem_q[0]
        }
      }),
      .w_out_v_i({
        {gen_sub[4].u_w_out.skid_valid_q, gen_sub[4].u_w_out.out_valid_q},
        {gen_sub[3].u_w_out.skid_valid_q, gen_sub[3].u_w_out.out_valid_q},
        {gen_sub[2].u_w_out.skid_valid_q, gen_sub[2].u_w_out.out_valid_q},
        {gen_sub[1].u_w_out.skid_valid_q, gen_sub[1].u_w_out.out_valid_q},
        {gen_sub[0].u_w_out.skid_valid_q, gen_sub[0].u_w_out.out_valid_q}
      }),
      .w_out_l_i({
        {gen_sub[4].u_w_out.skid_data_q.last, gen_sub[4].u_w_out.out_data_q.last},
        {gen_sub[3].u_w_out.skid_data_q.last, gen_sub[3].u_w_out.out_data_q.last},
        {gen_sub[2].u_w_out.skid_data_q.last, gen_sub[2].u_w_out.out_data_q.last},
        {gen_sub[1].u_w_out.skid_data_q.last, gen_sub[1].u_w_out.out_data_q.last},
        {gen_sub[0].u_w_out.skid_data_q.last, gen_sub[0].u_w_out.out_data_q.last}
      }),
      .w_out_m_i({
        {gen_sub[4].u_w_out.skid_data_q.data[1:0], gen_sub[4].u_w_out.out_data_q.data[1:0]},
        {gen_sub[3].u_w_out.skid_data_q.data[1:0], gen_sub[3].u_w_out.out_data_q.data[1:0]},
        {gen_sub[2].u_w_out.skid_data_q.data[1:0], gen_sub[2].u_w_out.out_data_q.data[1:0]},
        {gen_sub[1].u_w_out.skid_data_q.data[1:0], gen_sub[1].u_w_out.out_data_q.data[1:0]},
        {gen_sub[0].u_w_out.skid_data_q.data[1:0], gen_sub[0].u_w_out.out_data_q.data[1:0]}
      }),
      .w_in_v_i({
        {gen_mgr[2].u_w_in.skid_valid_q, gen_mgr[2].u_w_in.out_valid_q},
        {gen_mgr[1].u_w_in.skid_valid_q, gen_mgr[1].u_w_in.out_valid_q},
        {gen_mgr[0].u_w_in.skid_valid_q, gen_mgr[0].u_w_in.out_valid_q}
      }),
      .w_in_m_i({
        {gen_mgr[2].u_w_in.skid_data_q.data[1:0], gen_mgr[2].u_w_in.out_data_q.data[1:0]},
        {gen_mgr[1].u_w_in.skid_data_q.data[1:0], gen_mgr[1].u_w_in.out_data_q.data[1:0]},
        {gen_mgr[0].u_w_in.skid_data_q.data[1:0], gen_mgr[0].u_w_in.out_data_q.data[1:0]}
      }),
      .es_wr_busy_i(u_err_sub.wr_busy_q),
      .es_b_valid_i(u_err_sub.b_valid_q),
      .es_wr_m_i(u_err_sub.wr_id_q[7:5]),
      .es_rd_busy_i(u_err_sub.rd_busy_q),
      .es_rd_m_i(u_err_sub.rd_id_q[7:5])
  );

  bind nj_axi_err_sub nj_axi_err_sub_formal_props u_formal_props (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .axi_req_i(axi_req_i),
      .axi_rsp_i(axi_rsp_o),
      .wr_busy_i(wr_busy_q),
      .b_valid_i(b_valid_q),
      .rd_busy_i(rd_busy_q),
      .rd_left_i(rd_left_q),
      .rd_last_i(rd_last_q)
  );

endmodule
