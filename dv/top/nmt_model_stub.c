/* ===========================================================================
 * nmt_model_stub.c : placeholder for the reference model
 * ===========================================================================
 * Every call is accepted and nothing is modelled. The open call and every
 * grant answer NMT_MODEL_ABSENT, so a test that needs the model, or that
 * sees any grant, fails until the real model is linked in its place.
 */
#include <stdint.h>
#include "svdpi.h"

#ifdef __cplusplus
extern "C" {
#endif

#define NMT_MODEL_ABSENT (-1)

static const char *const stub_message =
    "reference model not linked, this build carries only its placeholder";

int nmt_model_open(const char *seed_name, int flows, int tenants)
{
    (void)seed_name;
    (void)flows;
    (void)tenants;
    return NMT_MODEL_ABSENT;
}

void nmt_model_reset(int64_t cycle)
{
    (void)cycle;
}

void nmt_model_reg_write(int64_t cycle, int addr, int data, int strb)
{
    (void)cycle;
    (void)addr;
    (void)data;
    (void)strb;
}

void nmt_model_event(int64_t cycle, int flow, int len, int flags)
{
    (void)cycle;
    (void)flow;
    (void)len;
    (void)flags;
}

void nmt_model_completion(int64_t cycle, int cls, int bytes)
{
    (void)cycle;
    (void)cls;
    (void)bytes;
}

void nmt_model_xoff(int64_t cycle, int xoff)
{
    (void)cycle;
    (void)xoff;
}

int nmt_model_grant(int64_t cycle, int flow, int cls, int len, int64_t time_ns)
{
    (void)cycle;
    (void)flow;
    (void)cls;
    (void)len;
    (void)time_ns;
    return NMT_MODEL_ABSENT;
}

const char *nmt_model_message(void)
{
    return stub_message;
}

#ifdef __cplusplus
}
#endif
