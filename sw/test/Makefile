# Host-side driver test: make -C sw/test
BUILD  ?= ../../build/ctrl/sw_test
CC     := gcc
CFLAGS := -std=c11 -Wall -Wextra -Werror -O2 -I../include
SRCS   := ../src/nj_driver.c ../src/nj_power.c ../src/nj_ral_mmio.c ../src/nj_dma.c \
          nj_driver_test.c

.PHONY: test
test: $(BUILD)/nj_driver_test
	$(BUILD)/nj_driver_test

$(BUILD)/nj_driver_test: $(SRCS) $(wildcard ../include/*.h)
	mkdir -p $(BUILD)
	$(CC) $(CFLAGS) $(SRCS) -o $@
