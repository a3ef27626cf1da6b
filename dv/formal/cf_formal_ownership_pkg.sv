// Configuration and row formats of the ownership proof.
package cf_formal_ownership_pkg;

  import cf_pkg::*;
  import cf_tagpipe_pkg::*;

  localparam cf_cfg_t Cfg = '{
      Sets: 2,
      AddrWidth: 11,
      UpIdWidth: 2,
      DnIdWidth: 2,
      SliceLsb: 8,
      SliceWidth: 0,
      ReturnSlots: 4,
      WriteSlots: 4,
      Mshrs: 4,
      MshrTargets: 2,
      WbufEntries: 4,
      WbufTrackers: 4,
      ReadQueue: 4,
      CompEntries: 2,
      ScrubStarveLimit: 4,
      LeaderSets: 1
  };

  `include "cf_typedef.svh"
`CF_TYPEDEF_ALL(Cfg)

  localparam int unsigned TagWidth = tag_width(Cfg);

  typedef logic [TagWidth-1:0] tag_t;
  typedef logic [WayWidth+LineIndexWidth-1:0] set_line_t;  // super-tag and line in a set

  // Row and pass formats of the tag pipeline.
  typedef struct packed {
    tag_t tag;
    line_state_t [SuperLines-1:0] lines;
  } stag_t;

  typedef stag_t [SuperTags-1:0] tag_row_t;

  typedef struct packed {
    tp_kind_e      kind;
    logic          walk;
    logic          maint;
    logic          has_line;
    laddr_t        laddr;
    part_t         part;
    rslot_t        rslot;
    wslot_t        wslot;
    logic          credit;
    logic          atomic;
    size_t         size;
    logic          dirty;
    logic          poison;
    logic          ack;
    logic          prefetch;
    logic          clean_fill;
    comp_idx_t     entry;
    way_t          way;
    logic          part_valid;
    part_t         filter_part;
    logic          range_valid;
    laddr_t        range_first;
    laddr_t        range_last;
    region_mask_t  regions;
    region_mask_t  mask;
    region_slots_t slots;
    slot_t         scrub_slot;
  } op_t;

  typedef struct packed {
    logic                  match_found;
    way_t                  match_way;
    logic                  present;
    line_state_t           line;
    logic                  free_tag;
    way_t                  free_way;
    way_t                  super_way;
    logic                  super_fail;
    logic                  at_quota;
    way_t                  group_way;
    logic [SuperLines-1:0] in_range;
  } lookup_t;

endpackage
