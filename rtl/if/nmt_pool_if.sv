// ============================================================================
// nmt_pool_if.sv : sublist pool allocation and free ports
// ============================================================================
interface nmt_pool_if #(
    parameter int unsigned PTR_W   = 8,
    parameter int unsigned BANKS   = 4,
    parameter int unsigned COUNT_W = 9
) ();

  // Free lists filled
  logic               init_done;

  // Allocation, taken in the cycle alloc_take is high
  logic               alloc_ready;
  logic [  BANKS-1:0] alloc_avoid;
  logic               alloc_take;
  logic [  PTR_W-1:0] alloc_ptr;

  // Release of one sublist per cycle
  logic               free_valid;
  logic [  PTR_W-1:0] free_ptr;

  // Sublists currently on the free lists
  logic [COUNT_W-1:0] free_count;

  modport pool(
      output init_done,
      output alloc_ready,
      input alloc_avoid,
      input alloc_take,
      output alloc_ptr,
      input free_valid,
      input free_ptr,
      output free_count
  );

  modport user(
      input init_done,
      input alloc_ready,
      output alloc_avoid,
      output alloc_take,
      input alloc_ptr,
      output free_valid,
      output free_ptr,
      input free_count
  );

  modport monitor(
      input init_done,
      input alloc_ready,
      input alloc_avoid,
      input alloc_take,
      input alloc_ptr,
      input free_valid,
      input free_ptr,
      input free_count
  );

endinterface
