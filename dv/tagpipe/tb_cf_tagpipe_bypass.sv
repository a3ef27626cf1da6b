// Testbench of the leader sets, the selector and the install count of cf_tagpipe_bypass.
module tb_cf_tagpipe_bypass;
  import cf_pkg::*;

  localparam int unsigned Sizes = 3;

  localparam cf_cfg_t LayoutCfg = '{
      Sets: 64,
      AddrWidth: CfTestCfg.AddrWidth,
      UpIdWidth: CfTestCfg.UpIdWidth,
      DnIdWidth: CfTestCfg.DnIdWidth,
      SliceLsb: CfTestCfg.SliceLsb,
      SliceWidth: CfTestCfg.SliceWidth,
      ReturnSlots: CfTestCfg.ReturnSlots,
      WriteSlots: CfTestCfg.WriteSlots,
      Mshrs: CfTestCfg.Mshrs,
      MshrTargets: CfTestCfg.MshrTargets,
      WbufEntries: CfTestCfg.WbufEntries,
      WbufTrackers: CfTestCfg.WbufTrackers,
      ReadQueue: CfTestCfg.ReadQueue,
      CompEntries: CfTestCfg.CompEntries,
      ScrubStarveLimit: CfTestCfg.ScrubStarveLimit,
      LeaderSets: CfTestCfg.LeaderSets
  };
  localparam int unsigned WatchdogCycles = 200000;

  logic clk;
  logic rst_n;
  logic [Sizes-1:0] done;
  int unsigned errors[Sizes];

  initial begin
    clk = 1'b0;
    forever #5 clk = !clk;
  end

  initial begin
    repeat (WatchdogCycles) @(posedge clk);
    $fatal(1, "watchdog: no end after %0d cycles", WatchdogCycles);
  end

  initial begin
    rst_n = 1'b0;
    repeat (3) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;
  end

  // CONFIGURATIONS
  // The slice of the top-level testbench (16 sets), the layout's (64 sets), both with 4
  // leaders per policy, and the full size (2,048 sets, 32 leaders per policy).
  for (genvar size = 0; size < Sizes; size++) begin : g_size
    localparam cf_cfg_t Cfg = (size == 0) ? CfTestCfg : ((size == 1) ? LayoutCfg : CfDefaultCfg);
    localparam int unsigned Sets = Cfg.Sets;
    localparam int unsigned Leaders = Cfg.LeaderSets;
    localparam int unsigned SetWidth = set_width(Cfg);
    localparam int unsigned LineAddrWidth = line_addr_width(Cfg);
    localparam int unsigned SelectorBits = $clog2(Leaders) + 4;
    localparam int unsigned Midpoint = 2 ** (SelectorBits - 1);
    localparam int unsigned SelectorTop = 2 ** SelectorBits - 1;
    localparam int unsigned Constituency = Sets / Leaders;

    bypass_mode_e                          mode;
    logic                                  read_valid;
    logic         [     LineAddrWidth-1:0] read_laddr;
    logic                                  move;
    logic         [          SetWidth-1:0] set;
    logic                                  install;
    logic                                  clean_fill;
    size_t                                 size_value;
    logic                                  present;
    logic                                  match_found;
    logic                                  free_tag;
    logic                                  at_quota;
    region_mask_t                          free_regions;
    logic                                  candidate_move;
    logic                                  need_free;
    logic                                  need_tag;
    logic                                  need_quota;
    logic                                  aware;
    logic                                  bypass;
    logic                                  low_priority;
    logic         [                   1:0] bypass_of;
    logic                                  leader_normal;
    logic                                  leader_aware;
    logic         [ InstallCountWidth-1:0] install_count;
    logic                                  t3_bypass;
    logic                                  t3_low_priority;
    logic         [SelectorFieldWidth-1:0] selector;
    logic                                  follower_aware;

    cf_tagpipe_bypass #(
        .Cfg(Cfg)
    ) u_bypass (
        .clk_i             (clk),
        .rst_ni            (rst_n),
        .mode_i            (mode),
        .min_size_i        (size_t'(RawSize)),
        .read_issue_valid_i(read_valid),
        .read_issue_laddr_i(read_laddr),
        .t2_move_i         (move),
        .t2_set_i          (set),
        .t2_install_i      (install),
        .t2_clean_fill_i   (clean_fill),
        .t2_size_i         (size_value),
        .t2_present_i      (present),
        .t2_match_found_i  (match_found),
        .t2_free_tag_i     (free_tag),
        .t2_at_quota_i     (at_quota),
        .t2_free_regions_i (free_regions),
        .region_alloc_i    ('1),
        .move_o            (candidate_move),
        .need_free_o       (need_free),
        .need_tag_o        (need_tag),
        .need_quota_o      (need_quota),
        .aware_o           (aware),
        .bypass_o          (bypass),
        .low_priority_o    (low_priority),
        .bypass_of_o       (bypass_of),
        .leader_normal_o   (leader_normal),
        .leader_aware_o    (leader_aware),
        .install_count_o   (install_count),
        .t3_bypass_o       (t3_bypass),
        .t3_low_priority_o (t3_low_priority),
        .selector_o        (selector),
        .follower_aware_o  (follower_aware)
    );

    // REFERENCE LEADERS
    // Constituency c spans sets c * Sets / L to (c + 1) * Sets / L - 1. Its normal leader is
    // its set c and its aware leader its set Sets / L - 1 - c, counted from its first set.
    function automatic logic is_normal_leader(int unsigned index);
      for (int unsigned home = 0; home < Leaders; home++) begin
        if (index == home * Constituency + home) return 1'b1;
      end
      return 1'b0;
    endfunction

    function automatic logic is_aware_leader(int unsigned index);
      for (int unsigned home = 0; home < Leaders; home++) begin
        if (index == home * Constituency + Constituency - 1 - home) return 1'b1;
      end
      return 1'b0;
    endfunction

    function automatic logic [LineAddrWidth-1:0] line_in_set(int unsigned index);
      logic [LineAddrWidth-1:0] laddr;
      laddr = LineAddrWidth'({$urandom, $urandom});
      laddr[LineIndexWidth+:SetWidth] = SetWidth'(index);
      return laddr;
    endfunction

    task automatic check(logic condition, string what);
      if (!condition) begin
        errors[size]++;
        if (errors[size] <= 20) $error("%0d sets: %s", Sets, what);
      end
    endtask

    task automatic read_in(int unsigned index);
      read_valid = 1'b1;
      read_laddr = line_in_set(index);
      @(negedge clk);
      read_valid = 1'b0;
    endtask

    initial begin
      int unsigned normal_count;
      int unsigned aware_count;
      int unsigned normal_set;
      int unsigned aware_set;
      int unsigned follower_set;
      int unsigned expected;

      done[size] = 1'b0;
      errors[size] = 0;
      mode = BypassOff;
      read_valid = 1'b0;
      read_laddr = '0;
      move = 1'b0;
      set = '0;
      install = 1'b0;
      clean_fill = 1'b0;
      size_value = size_t'(RawSize);
      present = 1'b0;
      match_found = 1'b1;
      free_tag = 1'b1;
      at_quota = 1'b0;
      free_regions = '1;
      wait (rst_n === 1'b1);
      @(negedge clk);

      // Leader decode over every set
      normal_count = 0;
      aware_count  = 0;
      for (int unsigned index = 0; index < Sets; index++) begin
        set = SetWidth'(index);
        #1;
        check(leader_normal === is_normal_leader(index), $sformatf(
              "set %0d normal leader %b", index, leader_normal));
        check(leader_aware === is_aware_leader(index), $sformatf(
              "set %0d aware leader %b", index, leader_aware));
        normal_count += 32'(leader_normal);
        aware_count += 32'(leader_aware);
      end
      check(normal_count == Leaders && aware_count == Leaders, $sformatf(
            "%0d normal and %0d aware leaders", normal_count, aware_count));

      // Examples of the architecture note
      if (Sets == 64) begin
        for (int unsigned item = 0; item < 4; item++) begin
          set = SetWidth'(item * 17);
          #1;
          check(leader_normal === 1'b1, $sformatf("set %0d is a normal leader", item * 17));
          set = SetWidth'(15 * (item + 1));
          #1;
          check(leader_aware === 1'b1, $sformatf("set %0d is an aware leader", 15 * (item + 1)));
        end
      end else if (Sets == 2048) begin
        for (int unsigned home = 0; home < Leaders; home++) begin
          set = SetWidth'({home[4:0], 1'b0, home[4:0]});
          #1;
          check(leader_normal === 1'b1, $sformatf("{%0d, 0, %0d} is a normal leader", home, home));
          set = SetWidth'({home[4:0], 1'b1, ~home[4:0]});
          #1;
          check(leader_aware === 1'b1, $sformatf("{%0d, 1, ~%0d} is an aware leader", home, home));
        end
      end
      @(negedge clk);

      normal_set = 0;
      aware_set = Constituency - 1;
      follower_set = 1;

      // Mode off holds the midpoint whatever is read
      check(32'(selector) == Midpoint, $sformatf("selector %0d out of reset", selector));
      read_in(normal_set);
      read_in(normal_set);
      check(32'(selector) == Midpoint, $sformatf("selector %0d in mode off", selector));
      check(!follower_aware, "followers aware in mode off");

      // Dueling: up to the top and held there
      mode = BypassDueling;
      expected = Midpoint;
      for (int unsigned step = 0; step < SelectorTop - Midpoint + 3; step++) begin
        read_in(normal_set);
        if (expected < SelectorTop) expected++;
        check(32'(selector) == expected, $sformatf("selector %0d, expected %0d", selector, expected
              ));
        check(follower_aware === (expected > Midpoint), "follower policy against the selector");
      end

      // Followers and non-leader reads leave it
      read_in(follower_set);
      check(32'(selector) == SelectorTop, "a follower read moved the selector");

      // Dueling: down to zero and held there
      for (int unsigned step = 0; step < SelectorTop + 3; step++) begin
        read_in(aware_set);
        if (expected > 0) expected--;
        check(32'(selector) == expected, $sformatf("selector %0d, expected %0d", selector, expected
              ));
        check(follower_aware === (expected > Midpoint), "follower policy against the selector");
      end
      check(selector == '0, "selector not at zero");

      // Every leader of each kind counts
      for (int unsigned home = 0; home < Leaders; home++) begin
        read_in(home * Constituency + home);
      end
      check(32'(selector) == Leaders, $sformatf(
            "selector %0d after one read per normal leader", selector));
      for (int unsigned home = 0; home < Leaders; home++) begin
        read_in(home * Constituency + Constituency - 1 - home);
      end
      check(selector == '0, "selector not back at zero");

      // Aware mode holds the value and every set is aware
      read_in(normal_set);
      mode = BypassAware;
      @(negedge clk);
      read_in(aware_set);
      read_in(normal_set);
      check(32'(selector) == 1, $sformatf("selector %0d in aware mode", selector));
      check(follower_aware, "followers not aware in aware mode");
      set = SetWidth'(normal_set);
      #1;
      check(aware, "normal leader not aware in aware mode");

      // Mode off again returns to the midpoint
      mode = BypassOff;
      @(negedge clk);
      check(32'(selector) == Midpoint, "selector not at the midpoint in mode off");

      // Every 32nd candidate that needs a victim is installed
      mode = BypassAware;
      install = 1'b1;
      clean_fill = 1'b1;
      match_found = 1'b0;
      free_tag = 1'b0;
      for (int unsigned candidate = 1; candidate <= 2 * InstallPeriod; candidate++) begin
        move = 1'b1;
        #1;
        check(need_tag && candidate_move, "candidate without a super-tag needs no victim");
        check(bypass === (candidate % InstallPeriod != 0), $sformatf(
              "candidate %0d bypass %b", candidate, bypass));
        check(low_priority === (candidate % InstallPeriod == 0), $sformatf(
              "candidate %0d low priority %b", candidate, low_priority));
        @(negedge clk);
        check(t3_bypass === (candidate % InstallPeriod != 0), "registered bypass");
        // A pass held in T2 does not advance the count
        move = 1'b0;
        @(negedge clk);
      end
      check(install_count == '0, "install count after two periods");

      // A candidate with room is installed at low priority, and mode off clears the count
      match_found = 1'b1;
      move = 1'b1;
      #1;
      check(!bypass && low_priority, "candidate with room not at low priority");
      @(negedge clk);
      check(install_count == '0, "a candidate with room advanced the count");
      match_found = 1'b0;
      @(negedge clk);
      check(install_count == 1, "count did not advance");
      mode = BypassOff;
      move = 1'b0;
      @(negedge clk);
      check(install_count == '0, "count not cleared in mode off");

      done[size] = 1'b1;
    end
  end

  initial begin
    wait (&done);
    if (errors.sum() == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED: %0d errors", errors.sum());
    end
    $finish;
  end

endmodule
