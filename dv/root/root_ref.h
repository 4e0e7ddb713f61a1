/* ============================================================================
 * root_ref.h : cycle reference of the class root
 * ============================================================================
 */
#ifndef ROOT_REF_H
#define ROOT_REF_H

#include <stdint.h>

#ifdef __cplusplus
extern "C" {
#endif

#define ROOT_REF_INC_RESET 0x00025A5Au

void root_ref_reset(void);
void root_ref_set_class(uint32_t cls, uint32_t rate, uint32_t burst, uint32_t limit);
void root_ref_cycle(uint32_t enable, uint32_t class_enable, uint32_t class_shape,
                    uint32_t time_inc, uint32_t xoff, uint32_t listed, uint32_t cpl_valid,
                    uint32_t cpl_class, uint32_t cpl_bytes, uint32_t *ready,
                    uint32_t *take_valid, uint32_t *take_class, uint32_t *xoff_seen,
                    uint32_t *underflow);
void root_ref_decide(uint32_t cls, uint32_t len);
long long root_ref_tokens(uint32_t cls);
uint32_t root_ref_inflight(uint32_t cls);

#ifdef __cplusplus
}
#endif

#endif
