// ============================================================================
// nmt_flowtab_pkg.sv : flow table record types
// ============================================================================
package nmt_flowtab_pkg;
  import nmt_pkg::*;

  // --------------------------------------------------------------------------
  // Flow status
  // --------------------------------------------------------------------------
  // An all-zero status is a free flow, so the initialization walk frees every
  // entry by clearing it.
  typedef struct packed {
    logic        added;
    logic        remove_pending;
    logic        move_pending;
    flow_state_e state;
  } flow_status_t;

  localparam int unsigned STATUS_W = $bits(flow_status_t);

  // --------------------------------------------------------------------------
  // Tags and pacing
  // --------------------------------------------------------------------------
  localparam int unsigned RELEASE_W = TIME_NS_W + RELEASE_FRAC_W;

  typedef logic [RELEASE_W-1:0] release_time_t;

  // rebase_tenant is the tenant whose virtual time a pending move rebases
  // against. release_advanced is set while the flow is in service when a
  // rate command has already advanced next_release for the granted frame.
  typedef struct packed {
    tag_t          start;
    tag_t          finish;
    inv_weight_t   inv_weight;
    inv_rate_t     inv_rate;
    release_time_t next_release;
    tenant_id_t    rebase_tenant;
    logic          release_advanced;
  } flow_tags_t;

  localparam int unsigned TAGS_W = $bits(flow_tags_t);

  // --------------------------------------------------------------------------
  // Tenant flow lists
  // --------------------------------------------------------------------------
  localparam int unsigned FLOW_COUNT_W = $clog2(MAX_CHILDREN + 1);

  typedef logic [FLOW_COUNT_W-1:0] flow_count_t;

  typedef struct packed {
    logic           valid;
    flow_id_t flow;
  } flow_link_t;

  typedef enum logic [2:0] {
    LINK_ADD         = 3'd0,
    LINK_REMOVE      = 3'd1,
    LINK_READ_TENANT = 3'd2,
    LINK_READ_NEXT   = 3'd3,
    LINK_CLEAR       = 3'd4
  } link_op_e;

  // --------------------------------------------------------------------------
  // Slot phases
  // --------------------------------------------------------------------------
  localparam logic PHASE_0 = 1'b0;
  localparam logic PHASE_1 = 1'b1;

endpackage
