// Simulation copies of the formal properties, bound into the units of the slice.
bind cf_tagpipe cf_sva_ownership #(
    .Cfg(Cfg)
) u_sva_ownership (
    .clk_i          (clk_i),
    .rst_ni         (rst_ni),
    .leave_i        (leave),
    .bptr_write_i   (bptr_write),
    .tags_write_i   (tags_write),
    .install_i      (t3_op.kind == cf_pkg::TpInstall),
    .bypass_i       (t3_bypass),
    .lru_write_i    (lru_write),
    .placed_i       (placed),
    .target_way_i   (target_way),
    .line_i         (t3_op.laddr[cf_pkg::LineIndexWidth-1:0]),
    .alloc_regions_i(alloc_regions),
    .old_bptr_i     (u_bptr.t3_row_q),
    .new_bptr_i     (new_bptr),
    .old_tags_i     (u_decide.t3_tags_q),
    .new_tags_i     (new_tags)
);

bind cf_mshr cf_sva_mshr #(
    .Entries      (Entries),
    .LineAddrWidth(LineAddrWidth)
) u_sva_mshr (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .valid_i    (lines_valid_o),
    .laddr_i    (lines_laddr_o),
    .req_valid_i(req_valid_i),
    .req_alloc_i(req_i.alloc),
    .req_laddr_i(req_i.laddr)
);

bind cf_wbuf cf_sva_wbuf #(
    .Entries      (Entries),
    .Trackers     (Trackers),
    .Writebacks   (Writebacks),
    .LineAddrWidth(LineAddrWidth)
) u_sva_wbuf (
    .clk_i          (clk_i),
    .rst_ni         (rst_ni),
    .valid_i        (valid),
    .unissued_i     (unissued),
    .laddr_i        (laddr_q),
    .wr_take_i      (wr_valid_o && wr_ready_i),
    .wr_tracker_i   (wr_o.tracker),
    .wr_laddr_i     (wr_o.laddr),
    .rsp_valid_i    (rsp_valid_i),
    .rsp_tracker_i  (rsp_i.tracker),
    .tracker_busy_i (tracker_busy_o),
    .tracker_laddr_i(tracker_laddr_o),
    .issue_valid_i  (issue_valid_o),
    .issue_entry_i  (issue_entry_o),
    .issue_tracker_i(issue_tracker_o),
    .resv_valid_i   (part_resv_valid_q),
    .resv_idx_i     (part_resv_idx_q),
    .offer_count_i  (free_count_o),
    .offer_list_i   (free_list_o),
    .alloc_now_i    (alloc_entries),
    .alloc_new_i    (alloc_new_q),
    .part_take_i    (part_valid_i && part_ready_o),
    .fwd_req_valid_i(fwd_req_valid_i),
    .fwd_req_idx_i  (fwd_req_i.wbuf),
    .fwd_take_i     (fwd_valid_o && fwd_ready_i),
    .fwd_take_idx_i (fwd_entry_q),
    .ram_we_i       (ram_we),
    .ram_waddr_i    (ram_waddr)
);

bind cf_ingress_order cf_sva_order #(
    .Slots  (Slots),
    .IdWidth(IdWidth),
    .Retires(Retires),
    .Allocs (Allocs)
) u_sva_order (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .alloc_valid_i (alloc_valid_i),
    .alloc_slot_i  (alloc_slot_i),
    .alloc_id_i    (alloc_id_i),
    .retire_valid_i(retire_valid_i),
    .retire_slot_i (retire_slot_i),
    .head_i        (head_o)
);

bind cf_csr cf_sva_counters #(
    .Counters    (Counters),
    .EventSources(EventSources)
) u_sva_counters (
    .clk_i    (clk_i),
    .rst_ni   (rst_ni),
    .clear_i  (counter_clear),
    .events_i (events_i),
    .counter_i(counter_q)
);

bind cf_mshr cf_sva_atomic #(
    .Entries    (Entries),
    .ReturnSlots(Cfg.ReturnSlots),
    .WriteSlots (Cfg.WriteSlots)
) u_sva_atomic (
    .clk_i            (clk_i),
    .rst_ni           (rst_ni),
    .valid_i          (lines_valid_o),
    .req_valid_i      (req_valid_i),
    .req_target_i     (!(req_i.alloc && req_i.prefetch)),
    .req_write_i      (req_i.write || req_i.atomic),
    .req_atomic_i     (req_i.atomic),
    .req_idx_i        (req_i.idx),
    .req_rslot_i      (req_i.rslot),
    .req_wslot_i      (req_i.wslot),
    .wdb_take_i       (wdb_rd_valid_o && wdb_rd_ready_i),
    .wdb_wslot_i      (wdb_rd_wslot_o),
    .wdb_data_valid_i (wdb_rd_data_valid_i),
    .wdb_kind_i       (wdb_rd_data_i.atomic.kind),
    .ret_take_i       (fill_ret_valid_o && fill_ret_ready_i),
    .ret_rslot_i      (fill_ret_o.rslot),
    .done_valid_i     (atomic_done_valid_o),
    .done_wslot_i     (atomic_done_o.wslot)
);


bind cf_slice cf_sva_walk #(
    .Mshrs        (Cfg.Mshrs),
    .CompEntries  (Cfg.CompEntries),
    .Passes       (cf_pkg::TpPasses),
    .Regions      (cf_pkg::Regions),
    .LineAddrWidth(LineAddrWidth),
    .SetWidth     (SetWidth),
    .CountWidth   (cf_pkg::DcmdCountWidth)
) u_sva_walk (
    .clk_i            (clk_i),
    .rst_ni           (rst_n),
    .pass_fire_i      (maint_op_valid && maint_op_ready),
    .pass_kind_i      (maint_op.kind),
    .pass_set_i       (maint_op.set),
    .tp_write_valid_i (tp_write_valid),
    .tp_write_set_i   (tp_write_set),
    .mshr_dirty_copy_i(mshr_dirty_copy),
    .mshr_laddr_i     (mshr_lines_laddr),
    .comp_dirty_copy_i(comp_dirty_copy),
    .comp_laddr_i     (comp_busy_laddr),
    .pd_req_i         (pd_req_o),
    .ram_en_i         (u_data.ram_en),
    .evict_end_i      (u_maint.walk_done && u_maint.evict_request && !status.maint_done),
    .dcmd_count_i     (dcmd_count),
    .dcmd_pop_i       (dcmd_pop)
);
