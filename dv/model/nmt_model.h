/* ============================================================================
 * nmt_model.h : transaction-level reference model of Normanton-TM
 * ============================================================================
 */
#ifndef NMT_MODEL_H
#define NMT_MODEL_H

#include <stdint.h>

#ifdef __cplusplus
extern "C" {
#endif

/* ----------------------------------------------------------------------------
 * Constants of the specification
 * ----------------------------------------------------------------------------
 */
#define NMT_N_VIS        24
#define NMT_N_REL        12
#define NMT_N_REF        64
#define NMT_N_XOFF       3
#define NMT_D_V          16
#define NMT_CLASSES      8
#define NMT_LEN_MIN      64
#define NMT_LEN_MAX      9216
#define NMT_INC_RESET    154202u
#define NMT_INC_BOUND    280868u
#define NMT_INV_WEIGHT_MAX 29826161u
#define NMT_RATE_MIN     83886u
#define NMT_RATE_MAX     3355443200u
#define NMT_TENANT_FLOWS 1024
#define NMT_INFLIGHT_MAX 0xffffffu

/* Event flags */
#define NMT_EVT_POST_GRANT 1u
#define NMT_EVT_EMPTY      2u

/* Error status bits */
#define NMT_ERR_EVT_FLOW       0
#define NMT_ERR_EVT_LEN        1
#define NMT_ERR_EVT_UNEXPECTED 2
#define NMT_ERR_CPL_UNDERFLOW  3
#define NMT_ERR_CMD_REFUSED    4

/* Command opcodes and status codes */
enum nmt_cmd_op {
  NMT_CMD_NOP = 0,
  NMT_CMD_CFG_TENANT = 1,
  NMT_CMD_ADD_FLOW = 2,
  NMT_CMD_REMOVE_FLOW = 3,
  NMT_CMD_MOVE_FLOW = 4,
  NMT_CMD_SET_FLOW_WEIGHT = 5,
  NMT_CMD_SET_FLOW_RATE = 6,
  NMT_CMD_SET_TENANT_WEIGHT = 7,
  NMT_CMD_SET_TENANT_RATE = 8,
  NMT_CMD_FLUSH_TENANT = 9
};

enum nmt_cmd_status {
  NMT_CMD_OK = 0,
  NMT_CMD_ERR_OPCODE = 1,
  NMT_CMD_ERR_FLOW_ID = 2,
  NMT_CMD_ERR_TENANT_ID = 3,
  NMT_CMD_ERR_CLASS = 4,
  NMT_CMD_ERR_WEIGHT = 5,
  NMT_CMD_ERR_SIGMA = 6,
  NMT_CMD_ERR_RATE = 7,
  NMT_CMD_ERR_NOT_IDLE = 8,
  NMT_CMD_ERR_IDLE = 9,
  NMT_CMD_ERR_NOT_READY = 10
};

/* Flow and tenant states, for inspection */
enum nmt_flow_state {
  NMT_FLOW_FREE = 0,
  NMT_FLOW_IDLE,
  NMT_FLOW_LISTED,
  NMT_FLOW_HEAD,
  NMT_FLOW_IN_SERVICE,
  NMT_FLOW_WAITING
};

enum nmt_tenant_state {
  NMT_TENANT_UNCONFIGURED = 0,
  NMT_TENANT_INACTIVE,
  NMT_TENANT_LISTED,
  NMT_TENANT_REFILLING,
  NMT_TENANT_DEFERRED,
  NMT_TENANT_WAITING
};

#define NMT_CLASS_SIGMA_REFUSED 1

/* Return codes of the calls */
#define NMT_MODEL_OK       0
#define NMT_MODEL_NONE     1  /* no class may take part in the decision */
#define NMT_MODEL_ERR_ARG  -1 /* value out of range */
#define NMT_MODEL_ERR_LATE -2 /* input or decision before a cycle already run */
#define NMT_MODEL_PENDING  -3 /* result of an input not yet applied */

/* ----------------------------------------------------------------------------
 * Usage
 * ----------------------------------------------------------------------------
 * The model runs cycle by cycle from reset (cycle 0) and applies each input
 * at its visibility cycle in the order of the Normanton-TM Block
 * Specification, section 7.2. Inputs are posted with the cycle in which the
 * block accepted them, and the model adds the visibility delay of section
 * 7.1. Commands are posted with their effect cycle E and pause changes with
 * the cycle from which the root sees them. Inputs may be posted in any
 * order, but never for a cycle and step that the model has already run.
 *
 * Posting returns a ticket. nmt_model_result gives the ticket's command
 * status, or for an event the error bit it raised (-1 when none), once the
 * model has run past the input.
 *
 * nmt_model_decide runs the model to the decision of cycle d, which must be
 * the decision cycle of a grant (recovered from its grant time), and returns
 * the flow, class and length that the decision grants.
 */
int nmt_model_init(uint32_t flows, uint32_t tenants);

/* Registers, posted with the cycle in which the write takes effect. Enables
 * default to on and in-flight limits to NMT_INFLIGHT_MAX until written. A
 * class sigma that breaks the sigma rule leaves the old one, and the ticket
 * result is then NMT_CLASS_SIGMA_REFUSED. */
int nmt_model_set_increment(unsigned long long cycle, uint32_t increment);
int nmt_model_set_enable(unsigned long long cycle, uint32_t block_enable,
                         uint32_t class_mask);
long long nmt_model_set_class(unsigned long long cycle, uint32_t class_id, uint32_t sigma,
                              uint32_t shaping, uint32_t rate, uint32_t burst,
                              uint32_t inflight_limit);

/* Pause as seen by the root from cycle seen_cycle on */
int nmt_model_post_pause(unsigned long long seen_cycle, uint32_t class_id, uint32_t paused);

/* Transfers, posted with their acceptance cycle */
long long nmt_model_post_event(unsigned long long cycle, uint32_t flow, uint32_t len,
                               uint32_t flags);
long long nmt_model_post_completion(unsigned long long cycle, uint32_t class_id,
                                    uint32_t bytes);

/* Command at its effect cycle, with arguments a0 upward in the order of the
 * command table of the specification, section 5.2 */
long long nmt_model_post_command(unsigned long long effect_cycle, uint32_t opcode,
                                 uint32_t a0, uint32_t a1, uint32_t a2, uint32_t a3, uint32_t a4,
                                 uint32_t a5, uint32_t a6);

int nmt_model_result(long long ticket);

/* Decision */
int nmt_model_decide(unsigned long long cycle, uint32_t *flow, uint32_t *class_id, uint32_t *len,
                     unsigned long long *time_ns);

/* Runs every step up to and including the completions of a cycle */
int nmt_model_run(unsigned long long cycle);

/* Inspection */
uint32_t nmt_model_errors(void);
void nmt_model_clear_errors(uint32_t mask);
int nmt_model_flow_state(uint32_t flow);
int nmt_model_tenant_state(uint32_t tenant);
unsigned long long nmt_model_time_ns(unsigned long long cycle);
uint32_t nmt_model_inflight(uint32_t class_id);

/* ----------------------------------------------------------------------------
 * Scoreboard calls
 * ----------------------------------------------------------------------------
 * These match the imports of the top-level scoreboard. Cycles are edge counts
 * of the testbench clock, and nmt_model_reset gives the count of cycle 0.
 * Events and completions carry their acceptance cycle, a register write the
 * cycle in which it takes effect (the rise of its write response), and a
 * pause change the cycle in which it is driven, seen from N_XOFF cycles
 * later. Register writes are decoded: CTRL, TIME_INC, ERR_STATUS clears, the
 * class registers and the command arguments reach the model, and a doorbell
 * queues a command that waits for its result.
 *
 * nmt_model_cmd_result takes each CMD_RESULT word with its CMD_RESULT_TIME,
 * recovers the effect cycle E and posts the command there. A grant is held
 * until no command without a result could take effect before its decision,
 * then its decision cycle is found from its grant time, the model runs to it
 * and its flow, class and length are compared. The grant calls return the
 * number of failures found by that call (zero when all agree), and
 * nmt_model_message gives the last one. hold_edge is the last edge at which
 * a grant was offered and not taken, or -1, and lets the board tell a
 * decision held back by a full grant FIFO from one held back for no reason.
 * No bound is specified for the latter, so the longest such wait and the
 * decisions past nmt_model_wait_bound are reported by nmt_model_final and
 * never fail.
 *
 * nmt_model_final checks what is still held, runs the model to the cycle
 * before the given edge and fails when the model still has a decision to
 * make or backlog left, so that a predicted grant that never came fails.
 * Every grant is also fed to a fluid-share checker per tenant, and a
 * violation is a failure.
 */
#define NMT_MODEL_MISMATCH 1
#define NMT_MODEL_ABSENT   -1

int nmt_model_open(const char *seed_name, int flows, int tenants);
void nmt_model_reset(long long cycle);
void nmt_model_wait_bound(int cycles);
void nmt_model_reg_write(long long cycle, int addr, int data, int strb);
void nmt_model_event(long long cycle, int flow, int len, int flags);
void nmt_model_completion(long long cycle, int cls, int bytes);
void nmt_model_xoff(long long cycle, int xoff);
int nmt_model_cmd_result(long long cycle, int result, int time_lo);
int nmt_model_grant(long long cycle, int flow, int cls, int len, long long time_ns);
int nmt_model_grant_held(long long cycle, int flow, int cls, int len, long long time_ns,
                         long long hold_edge);
int nmt_model_check(void);
int nmt_model_final(long long cycle);
long long nmt_model_grants_checked(void);
long long nmt_model_commands_checked(void);
int nmt_model_error_bits(void);
int nmt_model_dropped(void);
long long nmt_model_fluid_grants(void);
void nmt_model_fluid_report(int worst_count);
const char *nmt_model_message(void);

/* ----------------------------------------------------------------------------
 * Shaping, pacing and the release bound
 * ----------------------------------------------------------------------------
 * Every grant also goes to a token-bucket checker (bucket_check.h), which
 * follows the tenant shaping and flow pacing programmed by the commands and
 * the backlog reported by the events, and fails a grant that breaks the
 * shaping bound or comes before its flow's release time.
 *
 * For every release, the first decision after it is bounded by the
 * specification, section 6.11, when it chooses the released flow or tenant,
 * its class was the highest that could take part in every cycle from the
 * release on, no grant was held at the channel from the cycle before the
 * release and no increment above NMT_INC_BOUND was added from the due cycle
 * on. A late decision fails. nmt_model_final prints how many decisions
 * were bounded and how many were not, with the reason.
 *
 * nmt_model_bound_measure(1) turns late decisions into a measurement: they
 * fail nothing, and nmt_model_bound_report prints a line
 * "BOUND: checked C late N worst W" with the totals of the grants checked
 * since the model was opened, resets included, and W the largest lateness
 * in cycles.
 *
 * nmt_model_rate_mark opens a long-run window on a shaped tenant at its next
 * grant, and nmt_model_rate_check fails when the rate over the window is
 * outside the tolerance or cannot be decided.
 */
int nmt_model_rate_mark(int tenant);

/* Decisions that met other inputs in their own cycle, counted since the last
 * reset. NMT_MEET_ALL: an event, a refill outcome and a release were applied
 * in the decision's cycle. NMT_MEET_OUTCOME: the decision chose a tenant that
 * a refill outcome listed in that cycle, one or two cycles after the class's
 * previous decision. */
#define NMT_MEET_ALL     0
#define NMT_MEET_OUTCOME 1
#define NMT_MEET_KINDS   2
long long nmt_model_meets(int kind);
int nmt_model_rate_check(int tenant, int tolerance_ppm);
long long nmt_model_bound_checked(void);
long long nmt_model_time_raw(long long edge);
long long nmt_model_bound_late(void);
void nmt_model_bound_measure(int on);
void nmt_model_bound_report(void);
long long nmt_model_paced_grants(void);
long long nmt_model_tenant_bytes(int tenant);

/* ----------------------------------------------------------------------------
 * DPI-C imports
 * ----------------------------------------------------------------------------
 * The calls above use the C types that Verilator gives DPI imports: uint32_t
 * is int unsigned, int is int, unsigned long long is longint unsigned, long
 * long is longint, const char * is string and a pointer is an output
 * argument. For example:
 *
 *   import "DPI-C" function int nmt_model_open(input string seed_name,
 *                                              input int flows,
 *                                              input int tenants);
 *   import "DPI-C" function void nmt_model_event(input longint cycle,
 *                                                input int flow,
 *                                                input int len,
 *                                                input int flags);
 *   import "DPI-C" function int nmt_model_grant(input longint cycle,
 *                                               input int flow,
 *                                               input int cls,
 *                                               input int len,
 *                                               input longint time_ns);
 *   import "DPI-C" function longint nmt_model_post_command(
 *       input longint unsigned effect_cycle, input int unsigned opcode,
 *       input int unsigned a0, input int unsigned a1, input int unsigned a2,
 *       input int unsigned a3, input int unsigned a4, input int unsigned a5,
 *       input int unsigned a6);
 *   import "DPI-C" function int nmt_model_decide(input longint unsigned cycle,
 *                                                output int unsigned flow,
 *                                                output int unsigned class_id,
 *                                                output int unsigned len,
 *                                                output longint unsigned time_ns);
 */

#ifdef __cplusplus
}
#endif

#endif
