# RV64 test programs and their reference traces

TRACE_ROOT  := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))../..)
TRACE_BUILD ?= $(TRACE_ROOT)/build/tests
CASES_DIR   := $(TRACE_ROOT)/dv/tests/cases
TRACE_TOOL  := $(TRACE_ROOT)/dv/scripts/qemu_trace.py

RISCV_CC    ?= riscv64-unknown-elf-gcc
QEMU_RISCV  ?= qemu-riscv64
PYTHON      ?= python3

CASE_ARCH   := -march=rv64imac -mabi=lp64
CASE_CFLAGS := $(CASE_ARCH) -O2 -mno-strict-align -ffreestanding -fno-builtin \
               -fno-tree-loop-distribute-patterns -nostdlib -static -Wall -Wextra -Werror
CASE_COMMON := $(CASES_DIR)/crt0.S $(CASES_DIR)/support.c

C_CASES     := stack_spill memcpy_overlap linked_list misaligned_records callee_saved memmove_short \
               histogram pointer_chase
ASM_CASES   := known_values
CASES       := $(C_CASES) $(ASM_CASES)
TRACES      := $(addprefix $(TRACE_BUILD)/,$(addsuffix .trace,$(CASES)))

# Programs with atomics go to a folder of their own, which the plain replay does not read
ATOMIC_CASES  := spinlock atomic_counters
ATOMIC_BUILD  := $(TRACE_BUILD)/atomics
ATOMIC_TRACES := $(addprefix $(ATOMIC_BUILD)/,$(addsuffix .trace,$(ATOMIC_CASES)))

.PHONY: traces atomic_traces
traces: $(TRACES) $(ATOMIC_TRACES)
atomic_traces: $(ATOMIC_TRACES)

$(TRACE_BUILD) $(ATOMIC_BUILD):
	mkdir -p $@

# Build an atomic case on the shared start-up code
$(addprefix $(ATOMIC_BUILD)/,$(addsuffix .elf,$(ATOMIC_CASES))): $(ATOMIC_BUILD)/%.elf: \
    $(CASES_DIR)/%.c $(CASE_COMMON) $(CASES_DIR)/case.h | $(ATOMIC_BUILD)
	$(RISCV_CC) $(CASE_CFLAGS) -o $@ $(CASE_COMMON) $<

# Build a C case on the shared start-up code
$(addprefix $(TRACE_BUILD)/,$(addsuffix .elf,$(C_CASES))): $(TRACE_BUILD)/%.elf: \
    $(CASES_DIR)/%.c $(CASE_COMMON) $(CASES_DIR)/case.h | $(TRACE_BUILD)
	$(RISCV_CC) $(CASE_CFLAGS) -o $@ $(CASE_COMMON) $<

# Build an assembly case on its own
$(addprefix $(TRACE_BUILD)/,$(addsuffix .elf,$(ASM_CASES))): $(TRACE_BUILD)/%.elf: \
    $(CASES_DIR)/%.S | $(TRACE_BUILD)
	$(RISCV_CC) $(CASE_ARCH) -nostdlib -static -o $@ $<

# Run under QEMU and extract the trace
$(TRACE_BUILD)/%.trace: $(TRACE_BUILD)/%.elf $(TRACE_TOOL)
	$(PYTHON) $(TRACE_TOOL) --qemu $(QEMU_RISCV) -o $@ $<
