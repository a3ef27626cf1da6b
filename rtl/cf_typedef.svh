// Request and response structs between the units, sized from one configuration.
`ifndef CF_TYPEDEF_SVH
`define CF_TYPEDEF_SVH

// Declares every inter-unit struct for configuration CFG inside a module or
// testbench. Units receive these as type parameters.
// Index and address types only, for units that also take the structs as type
// parameters and so cannot redeclare them.
`define CF_TYPEDEF_INDEX(CFG) \
  typedef logic [cf_pkg::line_addr_width(CFG)-1:0] laddr_t; \
  typedef logic [cf_pkg::set_width(CFG)-1:0] set_t; \
  typedef logic [cf_pkg::index_width(CFG.ReturnSlots)-1:0] rslot_t; \
  typedef logic [cf_pkg::index_width(CFG.WriteSlots)-1:0] wslot_t; \
  typedef logic [cf_pkg::index_width(CFG.Mshrs)-1:0] mshr_idx_t; \
  typedef logic [cf_pkg::index_width(CFG.WbufEntries)-1:0] wbuf_idx_t; \
  typedef logic [cf_pkg::index_width(CFG.WbufTrackers)-1:0] wtrk_idx_t; \
  typedef logic [cf_pkg::index_width(CFG.CompEntries)-1:0] comp_idx_t;

`define CF_TYPEDEF_ALL(CFG) \
  `CF_TYPEDEF_INDEX(CFG) \
  \
  typedef struct packed { \
    cf_pkg::tp_kind_e kind; \
    laddr_t laddr; \
    cf_pkg::part_t part; \
    rslot_t rslot; \
    wslot_t wslot; \
    logic credit; \
    logic atomic; \
  } tp_req_t; \
  \
  typedef struct packed { \
    laddr_t laddr; \
    cf_pkg::part_t part; \
    logic [cf_pkg::SuperLines-1:0] valid_lines; \
  } pf_trigger_t; \
  \
  typedef struct packed { \
    laddr_t laddr; \
    cf_pkg::part_t part; \
  } pf_req_t; \
  \
  typedef struct packed { \
    laddr_t laddr; \
    cf_pkg::part_t part; \
    cf_pkg::line_t line; \
    logic dirty; \
    logic poison; \
    logic ack; \
    wslot_t wslot; \
    logic prefetch; \
    logic clean_fill; \
    logic dirty_copy; \
  } comp_in_t; \
  \
  typedef struct packed { \
    laddr_t laddr; \
    cf_pkg::part_t part; \
    cf_pkg::size_t size; \
    logic dirty; \
    logic poison; \
    comp_idx_t entry; \
    logic ack; \
    wslot_t wslot; \
    logic prefetch; \
    logic clean_fill; \
  } install_t; \
  \
  typedef struct packed { \
    comp_idx_t entry; \
    logic data_needed; \
  } install_done_t; \
  \
  typedef struct packed { \
    cf_pkg::tp_kind_e kind; \
    set_t set; \
    cf_pkg::way_t way; \
    logic part_valid; \
    cf_pkg::part_t part; \
    logic range_valid; \
    laddr_t range_first; \
    laddr_t range_last; \
    cf_pkg::region_mask_t regions; \
    laddr_t laddr; \
    cf_pkg::region_mask_t mask; \
    cf_pkg::region_slots_t slots; \
  } maint_op_t; \
  \
  typedef struct packed { \
    set_t set; \
    logic [cf_pkg::SlotWidth-1:0] slot; \
  } scrub_op_t; \
  \
  typedef struct packed { \
    cf_pkg::maint_op_e op; \
    laddr_t laddr; \
  } maint_req_t; \
  \
  typedef struct packed { \
    logic clean; \
    logic [cf_pkg::tag_width(CFG)-1:0] tag; \
    logic [cf_pkg::LineIndexWidth-1:0] line; \
  } scrub_owner_t; \
  \
  typedef struct packed { \
    cf_pkg::dcmd_kind_e kind; \
    set_t set; \
    cf_pkg::region_mask_t mask; \
    cf_pkg::region_slots_t slots; \
    cf_pkg::size_t size; \
    cf_pkg::sink_e sink; \
    rslot_t rslot; \
    mshr_idx_t mshr; \
    wbuf_idx_t wbuf; \
    comp_idx_t entry; \
    logic poison; \
    logic dirty; \
    laddr_t laddr; \
    cf_pkg::part_t part; \
    scrub_owner_t [cf_pkg::Regions-1:0] owner; \
  } dcmd_t; \
  \
  typedef struct packed { \
    rslot_t rslot; \
    logic [1:0] halves; \
    cf_pkg::line_t line; \
    logic error; \
  } ret_t; \
  \
  typedef struct packed { \
    mshr_idx_t mshr; \
    cf_pkg::line_t line; \
    logic error; \
  } mshr_data_t; \
  \
  typedef struct packed { \
    wbuf_idx_t wbuf; \
    cf_pkg::line_t line; \
    logic error; \
  } wbuf_data_t; \
  \
  typedef struct packed { \
    logic alloc; \
    mshr_idx_t idx; \
    laddr_t laddr; \
    cf_pkg::part_t part; \
    cf_pkg::mshr_src_e src; \
    wbuf_idx_t wbuf; \
    logic dirty; \
    logic write; \
    rslot_t rslot; \
    wslot_t wslot; \
    logic prefetch; \
    logic atomic; \
  } mshr_req_t; \
  \
  typedef struct packed { \
    wbuf_idx_t idx; \
    laddr_t laddr; \
    cf_pkg::part_t part; \
  } wb_alloc_t; \
  \
  typedef struct packed { \
    wbuf_idx_t wbuf; \
    mshr_idx_t mshr; \
  } fwd_req_t; \
  \
  typedef struct packed { \
    laddr_t laddr; \
    cf_pkg::part_t part; \
    cf_pkg::line_t line; \
    cf_pkg::strb_t strb; \
  } wb_part_t; \
  \
  typedef struct packed { \
    mshr_idx_t mshr; \
    laddr_t laddr; \
  } fill_req_t; \
  \
  typedef struct packed { \
    mshr_idx_t mshr; \
    cf_pkg::beat_t data; \
    logic error; \
    logic last; \
  } fill_beat_t; \
  \
  typedef struct packed { \
    wtrk_idx_t tracker; \
    laddr_t laddr; \
    cf_pkg::line_t line; \
    cf_pkg::strb_t strb; \
  } wb_req_t; \
  \
  typedef struct packed { \
    wtrk_idx_t tracker; \
    logic error; \
  } wb_rsp_t; \
  \
  typedef struct packed { \
    rslot_t rslot; \
    cf_pkg::line_t line; \
    logic error; \
  } fill_ret_t; \
  \
  typedef struct packed { \
    cf_pkg::line_t line; \
    cf_pkg::strb_t strb; \
    cf_pkg::atomic_t atomic; \
  } wdata_t; \
  \
  typedef struct packed { \
    wslot_t wslot; \
    logic error; \
  } atomic_done_t; \
  \
  typedef struct packed { \
    cf_pkg::sink_e sink; \
    rslot_t rslot; \
    mshr_idx_t mshr; \
    wbuf_idx_t wbuf; \
    laddr_t laddr; \
    logic dirty; \
    logic error; \
  } dec_ctx_t; \
  \
  typedef struct packed { \
    cf_pkg::err_kind_e kind; \
    laddr_t laddr; \
  } err_log_t;

`endif
