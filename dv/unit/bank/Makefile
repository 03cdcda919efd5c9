# Bank pipeline and MSHR unit tests, large and small builds

ROOT := $(abspath ../../..)
BUILD_DIR ?= $(ROOT)/build/unit/bank
BUILDS ?= large small
JOBS ?= 4

DIRECTED_TESTS := read_miss_hit write_hit_miss evict_dirty merge_read_shared nack_wake \
  victim_reserved snoop_write_back evict_crossing_write clean_owner clean_after_evict \
  clean_unique_lost fill_error commit_victim throughput clean_shared_owner way_wait \
  retire_fill retire_walk walk_busy_line maint_clean maint_range \
  evict_victim_holder data_double_error merge_before_snoop_data refetch_read refetch_merge \
  refetch_owner_data refetch_partial_write refetch_sparse_write refetch_mem_error \
  refetch_scrub refetch_reserved refetch_race refetch_busy_write refetch_partial_free \
  refetch_partial_busy refetch_busy_mem_error refetch_partial_snoop_data refetch_victim_write \
  refetch_victim_full refetch_victim_write_error evict_dirty_failed_write
DIRECTED_SEEDS := 1 2
RANDOM_TESTS := random random_narrow random_private random_reset
RANDOM_SEEDS := 1 2 3 4 5 6 7 8 9 10

SOURCES := \
  $(ROOT)/rtl/fl2_pkg.sv \
  $(sort $(wildcard $(ROOT)/rtl/if/*.sv)) \
  -F $(ROOT)/dv/models/sram/sram.f \
  -F $(ROOT)/rtl/mem/mem.f \
  -F $(ROOT)/rtl/array/array.f \
  -F $(ROOT)/rtl/bank/bank.f \
  -F $(ROOT)/rtl/bank/sva.f \
  -F $(ROOT)/rtl/array/sva.f \
  fl2_tb_bank_pkg.sv \
  fl2_tb_bank_model.sv \
  fl2_tb_bank_mem.sv \
  fl2_tb_bank_env.sv \
  fl2_tb_bank.sv

VERILATOR_FLAGS := --binary --timing --assert --x-initial unique --x-assign unique \
  -Wno-fatal -Wno-lint -Wno-style --top-module fl2_tb_bank +define+FL2_SRAM_BACKDOOR \
  --build-jobs $(JOBS) $(EXTRA_VERILATOR_FLAGS)

define_large :=
define_small := +define+FL2_CFG_SMALL

.PHONY: test build $(addprefix build-,$(BUILDS)) clean

# Both builds compile side by side, and the tests run in parallel
test:
	@$(MAKE) --no-print-directory -j2 build
	@./run_tests.sh "$(BUILD_DIR)" "$(BUILDS)" "$(DIRECTED_TESTS)" "$(DIRECTED_SEEDS)" \
	  "$(RANDOM_TESTS)" "$(RANDOM_SEEDS)" known_issues.txt $(JOBS)

build: $(addprefix build-,$(BUILDS))

$(addprefix build-,$(BUILDS)): build-%:
	@mkdir -p $(BUILD_DIR)/$*
	@echo "verilator: bank testbench, $* build"
	@verilator $(VERILATOR_FLAGS) $(define_$*) --Mdir $(BUILD_DIR)/$*/obj -o ../Vfl2_tb_bank \
	  $(SOURCES) > $(BUILD_DIR)/$*/build.log 2>&1 || \
	  { tail -40 $(BUILD_DIR)/$*/build.log; echo "bank testbench: $* build failed"; exit 1; }

clean:
	rm -rf $(BUILD_DIR)
