# ============================================================================
# test.mk : C checker and reference model self-tests
# ============================================================================
MODEL_DIR    := dv/model
MODEL_BUILD  := $(BUILD)/model
MODEL_CC     ?= gcc
MODEL_CFLAGS := -O2 -std=gnu11 -Wall -Wextra -Werror

TESTS += test-model-fluid test-model-bucket test-model-ref test-model-random test-model-dpi \
         test-model-fair-lead
.PHONY: test-model-fluid test-model-bucket test-model-ref test-model-random test-model-dpi \
        test-model-fair-lead

$(MODEL_BUILD)/test_fluid: $(MODEL_DIR)/test_fluid.c $(MODEL_DIR)/fluid_check.c $(MODEL_DIR)/fluid_check.h
	@mkdir -p $(@D)
	$(MODEL_CC) $(MODEL_CFLAGS) -o $@ $(filter %.c,$^) -lm

$(MODEL_BUILD)/test_bucket: $(MODEL_DIR)/test_bucket.c $(MODEL_DIR)/bucket_check.c $(MODEL_DIR)/bucket_check.h
	@mkdir -p $(@D)
	$(MODEL_CC) $(MODEL_CFLAGS) -o $@ $(filter %.c,$^) -lm

$(MODEL_BUILD)/test_model: $(MODEL_DIR)/test_model.c $(MODEL_DIR)/nmt_model.c $(MODEL_DIR)/nmt_model.h \
                           $(MODEL_DIR)/fluid_check.c $(MODEL_DIR)/fluid_check.h \
                           $(MODEL_DIR)/bucket_check.c $(MODEL_DIR)/bucket_check.h
	@mkdir -p $(@D)
	$(MODEL_CC) $(MODEL_CFLAGS) -o $@ $(filter %.c,$^) -lm

$(MODEL_BUILD)/test_model_random: $(MODEL_DIR)/test_model_random.c $(MODEL_DIR)/nmt_model.c \
                                  $(MODEL_DIR)/nmt_model.h $(MODEL_DIR)/fluid_check.c \
                                  $(MODEL_DIR)/fluid_check.h $(MODEL_DIR)/bucket_check.c \
                                  $(MODEL_DIR)/bucket_check.h
	@mkdir -p $(@D)
	$(MODEL_CC) $(MODEL_CFLAGS) -o $@ $(filter %.c,$^) -lm

$(MODEL_BUILD)/test_fair_lead: $(MODEL_DIR)/test_fair_lead.c $(MODEL_DIR)/nmt_model.c \
                               $(MODEL_DIR)/nmt_model.h $(MODEL_DIR)/fluid_check.c \
                               $(MODEL_DIR)/fluid_check.h $(MODEL_DIR)/bucket_check.c \
                               $(MODEL_DIR)/bucket_check.h
	@mkdir -p $(@D)
	$(MODEL_CC) $(MODEL_CFLAGS) -o $@ $(filter %.c,$^) -lm

# Other seeds can be run by setting MODEL_SEEDS
MODEL_SEEDS ?= 1 2 3

test-model-random: $(MODEL_BUILD)/test_model_random
	$< $(MODEL_SEEDS)

# Returning flows ahead of their fluid share: the hand-worked case and the
# two random seeds of 1 to 40 that show it
test-model-fair-lead: $(MODEL_BUILD)/test_fair_lead $(MODEL_BUILD)/test_model_random
	status=0; \
	$(MODEL_BUILD)/test_fair_lead || status=1; \
	$(MODEL_BUILD)/test_model_random 18 27 || status=1; \
	exit $$status

test-model-fluid: $(MODEL_BUILD)/test_fluid
	$<

test-model-bucket: $(MODEL_BUILD)/test_bucket
	$<

test-model-ref: $(MODEL_BUILD)/test_model
	$<

# DPI-C imports as the testbenches declare them, built by Verilator
MODEL_DPI_C := $(addprefix $(MODEL_DIR)/,fluid_check.c bucket_check.c nmt_model.c)

$(MODEL_BUILD)/dpi/Vnmt_model_dpi_tb: $(MODEL_DIR)/nmt_model_dpi_tb.sv $(MODEL_DPI_C) $(wildcard $(MODEL_DIR)/*.h)
	@mkdir -p $(@D)
	$(VERILATOR) --binary --assert -Wall --top-module nmt_model_dpi_tb --Mdir $(@D) \
	  -CFLAGS "-O2 -I$(CURDIR)/$(MODEL_DIR)" $< $(addprefix $(CURDIR)/,$(MODEL_DPI_C)) \
	  > $(@D)/build.log 2>&1 || { tail -n 40 $(@D)/build.log; exit 1; }

test-model-dpi: $(MODEL_BUILD)/dpi/Vnmt_model_dpi_tb
	$<
