// Monitors update the reference model with blocking calls on the clock edge.
/* verilator lint_off BLKSEQ */
/* verilator lint_off MULTIDRIVENPROC */
/* verilator lint_off UNUSEDSIGNAL */
module cf_tb_slice_monitor
  import cf_pkg::*;
  import cf_ref_comp_pkg::*;
  import cf_tb_pkg::*;
#(
    parameter int unsigned Slice = 0,
    parameter type dcmd_t = logic
) (
    input logic clk_i,
    input logic rst_ni,
    input logic init_done_i,

    // upstream port
    input logic [7:0] awid_i,
    input logic [TbAddrWidth-1:0] awaddr_i,
    input logic [7:0] awlen_i,
    input logic [2:0] awsize_i,
    input logic [1:0] awburst_i,
    input logic awvalid_i,
    input logic awready_i,
    input logic [BeatBits-1:0] wdata_i,
    input logic [BeatBytes-1:0] wstrb_i,
    input logic wlast_i,
    input logic wvalid_i,
    input logic wready_i,
    input logic [7:0] bid_i,
    input logic [1:0] bresp_i,
    input logic bvalid_i,
    input logic bready_i,
    input logic [7:0] arid_i,
    input logic [TbAddrWidth-1:0] araddr_i,
    input logic [7:0] arlen_i,
    input logic [2:0] arsize_i,
    input logic [1:0] arburst_i,
    input logic arvalid_i,
    input logic arready_i,
    input logic [7:0] rid_i,
    input logic [BeatBits-1:0] rdata_i,
    input logic [1:0] rresp_i,
    input logic rlast_i,
    input logic rvalid_i,
    input logic rready_i,

    // slice wiring
    input logic dcmd_valid_i,
    input logic dcmd_ready_i,
    input dcmd_t dcmd_i,
    input logic [index_width(TbCfg.CompEntries)-1:0] comp_rd_entry_i,
    input line_t comp_rd_stream_i,
    input line_t comp_rd_line_i,
    input logic comp_release_valid_i,
    input logic [index_width(TbCfg.CompEntries)-1:0] comp_release_entry_i,
    input logic tp_req_valid_i,
    input logic tp_req_ready_i,
    input logic install_valid_i,
    input logic install_ready_i,
    input logic maint_op_valid_i,
    input logic maint_op_ready_i,
    input logic scrub_valid_i,
    input logic scrub_ready_i
);

  typedef struct {
    int unsigned entry;
    int unsigned size;
    key_t key;
    bit poison;
    int unsigned cycle;
    bit captured;
    line_t stream;
    line_t line;
  } install_check_t;

  localparam int unsigned ReleaseTimeout = 200;

  install_check_t installs[$];
  logic init_done_q;

  function automatic int unsigned popcount(region_mask_t mask);
    int unsigned count;
    count = 0;
    for (int unsigned region = 0; region < Regions; region++) begin
      count += int'(mask[region]);
    end
    return count;
  endfunction

  function automatic void finish_install(install_check_t install);
    ref_enc_t encoding;
    line_history entry;
    int unsigned bits;
    installs_checked[Slice]++;
    if (!install.captured) begin
      fail($sformatf(
           "slice %0d compressor entry %0d released without being read", Slice, install.entry));
      return;
    end
    entry = history(install.key);
    if (install.poison) begin
      if (install.size != RawSize) begin
        fail($sformatf(
             "slice %0d poisoned install of %h has size %0d", Slice, install.key, install.size));
      end
      return;
    end
    encoding = cf_ref_encode(install.line);
    if (int'(encoding.size) != install.size) begin
      fail($sformatf(
           "slice %0d install of %h has size %0d, reference %0d",
           Slice,
           install.key,
           install.size,
           encoding.size
           ));
    end else begin
      bits = install.size * SubBlockBits;
      for (int unsigned index = 0; index < bits; index++) begin
        if (install.stream[index] !== encoding.stored[index]) begin
          fail($sformatf(
               "slice %0d install of %h: stream bit %0d differs from the reference",
               Slice,
               install.key,
               index
               ));
          break;
        end
      end
    end
    if (entry.mode == ModeOkay && !entry.lost && !line_is_current(install.key, install.line)) begin
      fail($sformatf(
           "slice %0d install of %h holds %h, not a current value of the line",
           Slice,
           install.key,
           install.line
           ));
    end
  endfunction

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      installs.delete();
      placements[Slice].delete();
      recent_writes[Slice].delete();
      init_done_q <= 1'b0;
    end else begin
      init_done_q <= init_done_i;

      // The reset walk rewrites every set, so rows written before it ends are not checked.
      if (init_done_i === 1'b1) begin
        check_written_sets(Slice);
      end else begin
        shadow_written[Slice].delete();
      end
      if (init_done_i === 1'b1 && init_done_q !== 1'b1) begin
        restart_activity(Slice);
      end

      // UPSTREAM
      if (awvalid_i === 1'b1 && awready_i === 1'b1) begin
        on_aw(Slice, int'(awid_i), awaddr_i, awlen_i, awsize_i, awburst_i);
        last_progress = cycle;
      end
      if (wvalid_i === 1'b1 && wready_i === 1'b1) begin
        on_w(Slice, wdata_i, wstrb_i, wlast_i);
        last_progress = cycle;
      end
      if (arvalid_i === 1'b1 && arready_i === 1'b1) begin
        on_ar(Slice, int'(arid_i), araddr_i, arlen_i, arsize_i, arburst_i);
        last_progress = cycle;
      end
      if (rvalid_i === 1'b1 && rready_i === 1'b1) begin
        on_r(Slice, int'(rid_i), rdata_i, rresp_i, rlast_i);
        last_progress = cycle;
      end
      if (bvalid_i === 1'b1 && bready_i === 1'b1) begin
        on_b(Slice, int'(bid_i), bresp_i);
        last_progress = cycle;
      end

      // TAGPIPE PASSES
      pass_kinds[Slice][0] += int'(tp_req_valid_i === 1'b1 && tp_req_ready_i === 1'b1);
      pass_kinds[Slice][1] += int'(install_valid_i === 1'b1 && install_ready_i === 1'b1);
      pass_kinds[Slice][2] += int'(maint_op_valid_i === 1'b1 && maint_op_ready_i === 1'b1);
      pass_kinds[Slice][3] += int'(scrub_valid_i === 1'b1 && scrub_ready_i === 1'b1);
      tagpipe_passes[Slice] = pass_kinds[Slice][0] + pass_kinds[Slice][1] + pass_kinds[Slice][2] +
          pass_kinds[Slice][3];

      // DATA COMMANDS
      if (dcmd_valid_i === 1'b1 && dcmd_ready_i === 1'b1) begin
        key_t key;
        key = key_of_laddr(Slice, tb_laddr_t'(dcmd_i.laddr));
        case (dcmd_i.kind)
          DcWrite: begin
            install_check_t install;
            recent_write_t recent;
            placement_t placement;
            if (int'(dcmd_i.size) != popcount(dcmd_i.mask)) begin
              fail($sformatf(
                   "slice %0d install of %h has size %0d and region mask %b",
                   Slice,
                   key,
                   dcmd_i.size,
                   dcmd_i.mask
                   ));
            end
            install.entry = int'(dcmd_i.entry);
            install.size = int'(dcmd_i.size);
            install.key = key;
            install.poison = dcmd_i.poison;
            install.cycle = cycle;
            install.captured = 1'b0;
            installs.push_back(install);
            placement.mask = dcmd_i.mask;
            placement.slots = dcmd_i.slots;
            placement.set = int'(dcmd_i.set);
            placement.size = int'(dcmd_i.size);
            placements[Slice][key] = placement;
            recent.cycle = cycle;
            recent.set = int'(dcmd_i.set);
            recent.mask = dcmd_i.mask;
            recent.slots = dcmd_i.slots;
            recent_writes[Slice].push_back(recent);
            if (recent_writes[Slice].size() > 8) begin
              void'(recent_writes[Slice].pop_front());
            end
            expected_region_writes[Slice] += popcount(dcmd_i.mask);
          end
          DcRead: begin
            expected_region_reads[Slice] += popcount(dcmd_i.mask);
            if (int'(dcmd_i.size) != popcount(dcmd_i.mask)) begin
              fail($sformatf(
                   "slice %0d read of %h has size %0d and region mask %b",
                   Slice,
                   key,
                   dcmd_i.size,
                   dcmd_i.mask
                   ));
            end
            if (dcmd_i.size == '0 && dcmd_i.mask == '0) begin
              // zero line, no region to check
            end else if (!placements[Slice].exists(key)) begin
              fail($sformatf("slice %0d reads line %h, which was never installed", Slice, key));
            end else begin
              placement_t placement;
              placement = placements[Slice][key];
              if (placement.mask != dcmd_i.mask || placement.size != int'(dcmd_i.size) ||
                  placement.set != int'(dcmd_i.set)) begin
                fail($sformatf(
                     "slice %0d reads %h with mask %b size %0d, installed with %b size %0d",
                     Slice,
                     key,
                     dcmd_i.mask,
                     dcmd_i.size,
                     placement.mask,
                     placement.size
                     ));
              end
              for (int unsigned region = 0; region < Regions; region++) begin
                if (dcmd_i.mask[region] && dcmd_i.slots[region] != placement.slots[region]) begin
                  fail($sformatf(
                       "slice %0d reads %h from slot %0d of region %0d, installed in %0d",
                       Slice,
                       key,
                       dcmd_i.slots[region],
                       region,
                       placement.slots[region]
                       ));
                end
              end
            end
          end
          DcScrub: begin
            scrub_commands[Slice]++;
          end
          default: begin
          end
        endcase
      end

      // COMPRESSOR ENTRIES
      foreach (installs[index]) begin
        if (int'(comp_rd_entry_i) == installs[index].entry) begin
          installs[index].captured = 1'b1;
          installs[index].stream = comp_rd_stream_i;
          installs[index].line = comp_rd_line_i;
        end
      end
      if (comp_release_valid_i === 1'b1) begin
        int found;
        found = -1;
        foreach (installs[index]) begin
          if (found < 0 && installs[index].entry == int'(comp_release_entry_i)) begin
            found = index;
          end
        end
        if (found >= 0) begin
          finish_install(installs[found]);
          installs.delete(found);
        end
      end
      foreach (installs[index]) begin
        if (installs[index].cycle + ReleaseTimeout == cycle) begin
          fail($sformatf(
               "slice %0d compressor entry %0d not released %0d cycles after its install",
               Slice,
               installs[index].entry,
               ReleaseTimeout
               ));
        end
      end
    end
  end

  logic unused_inputs;
  assign unused_inputs = ^{comp_release_entry_i, wlast_i};

endmodule
