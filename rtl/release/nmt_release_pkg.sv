// ============================================================================
// nmt_release_pkg.sv : release list widths, sizes and order
// ============================================================================
package nmt_release_pkg;
  import nmt_pkg::*;

  // --------------------------------------------------------------------------
  // Timing
  // --------------------------------------------------------------------------
  // The unit keeps its own list time, which follows the client's logical
  // cycle. FRONT_HISTORY targets are kept exact, and larger steps are taken
  // in powers of two of the increment, up to 2^(STRIDES-1) cycles.
  localparam int unsigned CYCLE_W = 32;
  localparam int unsigned FRONT_HISTORY = 16;
  localparam int unsigned STRIDES = 12;
  localparam int unsigned FRONT_TARGETS = FRONT_HISTORY + STRIDES;
  localparam int unsigned FRONT_TIME_W = TIME_FRAC_W + KEY_W;

  // --------------------------------------------------------------------------
  // Group buffers and engine
  // --------------------------------------------------------------------------
  localparam int unsigned BUFFER_DEPTH = 16;
  localparam int unsigned RELEASE_HEAD_N = 16;
  localparam int unsigned SELECT_BLOCK = 8;
  localparam int unsigned OUTSIDE_SLOTS = 4;
  localparam int unsigned REQUEST_DEPTH = 32;
  localparam int unsigned OUTPUT_DEPTH = 8;
  localparam int unsigned SEQ_W = 8;
  localparam int unsigned RELEASE_TAG_W = 2;

  // --------------------------------------------------------------------------
  // Releases
  // --------------------------------------------------------------------------
  localparam int unsigned RELEASE_TIME_W = TIME_NS_W + RELEASE_FRAC_W;

  typedef logic [RELEASE_TIME_W-1:0] release_time_t;
  typedef logic [CYCLE_W-1:0] cycle_t;
  typedef logic [FRONT_TIME_W-1:0] front_time_t;

  typedef enum logic {
    REL_FLOW   = 1'b0,
    REL_TENANT = 1'b1
  } release_kind_e;

  // A listed entry keeps the release key in the rank field and the arrival
  // stamp in the eligibility field.
  typedef olist_entry_t release_entry_t;

  // Whole ns rounded up, modulo 2^24. The low bits alone give the key, so
  // the increment is only as wide as the key.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic key_t release_key(input release_time_t release_time);
    return release_time[RELEASE_FRAC_W+:KEY_W] + KEY_W'(release_time[RELEASE_FRAC_W-1:0] != '0);
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // Order fields of an entry, kept where the id is not needed
  typedef struct packed {
    key_t rank;
    key_t key;
  } release_order_t;

  /* verilator lint_off UNUSEDSIGNAL */
  function automatic release_order_t order_of(input release_entry_t entry);
    return '{rank: entry.rank, key: entry.key};
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // List order: key first, then stamp, both wrap-safe. The id takes no part.
  function automatic logic order_before(input release_order_t a, input release_order_t b);
    if (a.rank != b.rank) begin
      return key_lt(a.rank, b.rank);
    end
    return key_lt(a.key, b.key);
  endfunction

  function automatic logic entry_before(input release_entry_t a, input release_entry_t b);
    return order_before(order_of(a), order_of(b));
  endfunction

  // Wrap-safe cycle compare, a precedes or equals b
  function automatic logic cycle_le(input cycle_t a, input cycle_t b);
    cycle_t diff;
    diff = b - a;
    return !diff[CYCLE_W-1];
  endfunction

  // Key a is due at the list time base + step. The sum is never formed:
  // base, step and -a are added in carry-save form, so the check costs one
  // compare after registers.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic key_le_sum(input key_t a, input front_time_t base,
                                      input front_time_t step);
    key_t                 base_key;
    key_t                 step_key;
    key_t                 not_a;
    key_t                 sum;
    key_t                 carry;
    logic [TIME_FRAC_W:0] fraction;
    key_t                 diff;
    base_key = base[TIME_FRAC_W+:KEY_W];
    step_key = step[TIME_FRAC_W+:KEY_W];
    not_a = ~a;
    fraction = {1'b0, base[TIME_FRAC_W-1:0]} + {1'b0, step[TIME_FRAC_W-1:0]};
    sum = base_key ^ step_key ^ not_a;
    carry = {
      (base_key[KEY_W-2:0] & step_key[KEY_W-2:0]) |
                (base_key[KEY_W-2:0] & not_a[KEY_W-2:0]) |
                (step_key[KEY_W-2:0] & not_a[KEY_W-2:0]),
      1'b1
    };
    diff = sum + carry + KEY_W'(fraction[TIME_FRAC_W]);
    return !diff[KEY_W-1];
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // Whole ns of a list time, modulo 2^24
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic key_t front_key(input front_time_t front_time);
    return front_time[TIME_FRAC_W+:KEY_W];
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

endpackage
