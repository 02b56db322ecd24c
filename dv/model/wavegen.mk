# Waveform generator, included from the top Makefile

WAVEGEN_SOURCE_DIR := dv/model
WAVEGEN_BUILD_DIR := $(or $(BUILD),build)/gen

# Contraction into fused multiply-adds would change the codes on hosts that
# have them, so it stays off, also for the DPI build under Verilator.
WAVEGEN_DPI_CFLAGS := -ffp-contract=off
WAVEGEN_CFLAGS := -O2 -std=c99 -Wall -Wextra -Werror $(WAVEGEN_DPI_CFLAGS)
WAVEGEN_DPI_SOURCES := $(WAVEGEN_SOURCE_DIR)/kgl_wavegen.c $(WAVEGEN_SOURCE_DIR)/kgl_wavegen_dpi.c
WAVEGEN_HEADER := $(WAVEGEN_SOURCE_DIR)/kgl_wavegen.h
WAVEGEN := $(WAVEGEN_BUILD_DIR)/kgl_wavegen

$(WAVEGEN): $(WAVEGEN_SOURCE_DIR)/kgl_wavegen.c $(WAVEGEN_SOURCE_DIR)/kgl_wavegen_main.c $(WAVEGEN_HEADER)
	mkdir -p $(WAVEGEN_BUILD_DIR)
	$(CC) $(WAVEGEN_CFLAGS) -o $@ $(filter %.c,$^) -lm

$(WAVEGEN_BUILD_DIR)/kgl_wavegen_dpi.o: $(WAVEGEN_SOURCE_DIR)/kgl_wavegen_dpi.c $(WAVEGEN_HEADER)
	mkdir -p $(WAVEGEN_BUILD_DIR)
	$(CC) $(WAVEGEN_CFLAGS) -c -o $@ $<

.PHONY: wavegen-check
wavegen-check: $(WAVEGEN) $(WAVEGEN_BUILD_DIR)/kgl_wavegen_dpi.o
	$(WAVEGEN) -c
