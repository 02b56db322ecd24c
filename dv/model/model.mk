# Reference model, included from the top Makefile

MODEL_SOURCE_DIR := dv/model
MODEL_BUILD_DIR := $(or $(BUILD),build)/cmodel
MODEL_CFLAGS := -O2 -std=c99 -Wall -Wextra -Werror
MODEL_INCLUDES := -I$(MODEL_SOURCE_DIR) -Isw/include
MODEL_HEADERS := $(MODEL_SOURCE_DIR)/kgl_model.h sw/include/kgl_regs.h
MODEL_UNITS := lane build back packets ring dpi
MODEL_OBJECTS := $(patsubst %,$(MODEL_BUILD_DIR)/kgl_model_%.o,$(MODEL_UNITS))
MODEL_LIBRARY := $(MODEL_BUILD_DIR)/libkgl_model.a
MODEL_SELFTEST := $(MODEL_BUILD_DIR)/kgl_model_selftest

$(MODEL_BUILD_DIR)/kgl_model_%.o: $(MODEL_SOURCE_DIR)/kgl_model_%.c $(MODEL_HEADERS)
	mkdir -p $(MODEL_BUILD_DIR)
	$(CC) $(MODEL_CFLAGS) -fPIC $(MODEL_INCLUDES) -c -o $@ $<

$(MODEL_LIBRARY): $(MODEL_OBJECTS)
	rm -f $@
	$(AR) rcs $@ $^

$(MODEL_SELFTEST): $(MODEL_SOURCE_DIR)/kgl_model_selftest.c $(MODEL_HEADERS) $(MODEL_LIBRARY)
	$(CC) $(MODEL_CFLAGS) $(MODEL_INCLUDES) -o $@ $< $(MODEL_LIBRARY) -lm

.PHONY: model-check
model-check: $(MODEL_SELFTEST)
	$(MODEL_SELFTEST)
