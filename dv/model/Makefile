# ==============================================================================
# Makefile
# Reference model library and its stand-alone programs
# ==============================================================================

CC       := gcc
# -O3 changes no output of the test programs and saves a few percent of
# their run time. No -march option, so that every host runs the same code.
CFLAGS   := -O3 -std=c99 -Wall -Wextra -pedantic
BUILD    := ../../build/model
PROFILES := ../../sw
VLT_ROOT := $(shell verilator --getenv VERILATOR_ROOT 2>/dev/null)
CPPFLAGS := -I. -I$(PROFILES)

LIB_SRC  := scw_ref.c scw_frame.c scw_tx.c scw_chan.c scw_win.c scw_rx.c scw_chainsim.c
LIB_OBJ  := $(LIB_SRC:%.c=$(BUILD)/%.o)
PROGRAMS := test_model test_accuracy test_boundary test_align_hits test_release
RUNS     := accuracy_56 accuracy_56_m3 accuracy_78_m3 accuracy_78 dpi boundary model align_hits release girth

.PHONY: all test clean release-values $(RUNS:%=run-%)

.SECONDARY:

all: $(PROGRAMS:%=$(BUILD)/%) $(BUILD)/libscw_model.a

# ------------------------------------------------------------------------------
# Build
# ------------------------------------------------------------------------------

$(BUILD):
	mkdir -p $@

$(BUILD)/%.o: %.c $(wildcard *.h) $(PROFILES)/scw_profiles.h | $(BUILD)
	$(CC) $(CFLAGS) $(CPPFLAGS) -c -o $@ $<

$(BUILD)/libscw_model.a: $(LIB_OBJ)
	ar rcs $@ $^

$(BUILD)/%: $(BUILD)/%.o $(BUILD)/libscw_model.a
	$(CC) -o $@ $< $(BUILD)/libscw_model.a -lm

# ------------------------------------------------------------------------------
# Test runs, two at a time, each into its own log
# ------------------------------------------------------------------------------

test: all
	@rm -f $(BUILD)/*.log
	@$(MAKE) --no-print-directory -k -j2 $(RUNS:%=run-%) || true
	@cat $(RUNS:%=$(BUILD)/%.log) 2>/dev/null | grep -E '^(PASS|FAIL|XFAIL)' > $(BUILD)/summary.txt || true
	@for r in $(RUNS); do test -s $(BUILD)/$$r.log || echo "FAIL $$r: no result" >> $(BUILD)/summary.txt; done
	@passed=$$(grep -c '^PASS' $(BUILD)/summary.txt); failed=$$(grep -c '^FAIL' $(BUILD)/summary.txt); \
	  xfailed=$$(grep -c '^XFAIL' $(BUILD)/summary.txt); \
	  grep -E '^X?FAIL' $(BUILD)/summary.txt || true; \
	  echo "$$passed passed, $$failed failed, $$xfailed known to fail"; test $$failed -eq 0

run-model: $(BUILD)/test_model
	$< > $(BUILD)/model.log 2>&1 || echo "FAIL test_model exit status" >> $(BUILD)/model.log
	@cat $(BUILD)/model.log

run-accuracy_56: $(BUILD)/test_accuracy
	$< 0 > $(BUILD)/accuracy_56.log 2>&1 || echo "FAIL test_accuracy 5/6 exit status" >> $(BUILD)/accuracy_56.log
	@cat $(BUILD)/accuracy_56.log

run-accuracy_78: $(BUILD)/test_accuracy
	$< 1 > $(BUILD)/accuracy_78.log 2>&1 || echo "FAIL test_accuracy 7/8 exit status" >> $(BUILD)/accuracy_78.log
	@cat $(BUILD)/accuracy_78.log

run-accuracy_56_m3: $(BUILD)/test_accuracy
	$< 2 > $(BUILD)/accuracy_56_m3.log 2>&1 || echo "FAIL test_accuracy 5/6 memory 3 exit status" >> $(BUILD)/accuracy_56_m3.log
	@cat $(BUILD)/accuracy_56_m3.log

run-accuracy_78_m3: $(BUILD)/test_accuracy
	$< 3 > $(BUILD)/accuracy_78_m3.log 2>&1 || echo "FAIL test_accuracy 7/8 memory 3 exit status" >> $(BUILD)/accuracy_78_m3.log
	@cat $(BUILD)/accuracy_78_m3.log

run-align_hits: $(BUILD)/test_align_hits
	$< ../tests/cases/model_align_hits.txt > $(BUILD)/align_hits.log 2>&1 || \
	  echo "FAIL test_align_hits exit status" >> $(BUILD)/align_hits.log
	@cat $(BUILD)/align_hits.log

run-boundary: $(BUILD)/test_boundary
	$< > $(BUILD)/boundary.log 2>&1 || echo "FAIL test_boundary exit status" >> $(BUILD)/boundary.log
	@cat $(BUILD)/boundary.log

run-release: $(BUILD)/test_release
	$< > $(BUILD)/release.log 2>&1 || echo "FAIL test_release exit status" >> $(BUILD)/release.log
	@cat $(BUILD)/release.log

run-girth: | $(BUILD)
	@if test -f $(PROFILES)/Makefile && grep -q '^check:' $(PROFILES)/Makefile; then \
	  if $(MAKE) --no-print-directory -C $(PROFILES) check > $(BUILD)/girth.out 2>&1; \
	  then echo "PASS profile checker (girth)" > $(BUILD)/girth.log; \
	  else echo "FAIL profile checker (girth)" > $(BUILD)/girth.log; fi; \
	  cat $(BUILD)/girth.out; \
	else echo "FAIL profile checker (girth): sw check target missing" > $(BUILD)/girth.log; fi
	@cat $(BUILD)/girth.log

# The DPI layer is compiled as C and C++ against the simulator's svdpi.h,
# then the smoke bench runs the model from SystemVerilog.
DPI_SRC := scw_dpi.c $(LIB_SRC)
DPI_DIR := $(BUILD)/dpi_smoke

run-dpi: | $(BUILD)
	@rm -f $(BUILD)/dpi.log
	@if test -n "$(VLT_ROOT)" && test -f "$(VLT_ROOT)/include/vltstd/svdpi.h" && \
	  $(CC) $(CFLAGS) $(CPPFLAGS) -I$(VLT_ROOT)/include/vltstd -c -o $(BUILD)/scw_dpi.o scw_dpi.c && \
	  g++ -x c++ -O2 -Wall $(CPPFLAGS) -I$(VLT_ROOT)/include/vltstd -c -o $(BUILD)/scw_dpi_cpp.o scw_dpi.c; \
	then echo "PASS DPI layer compiles as C and C++" >> $(BUILD)/dpi.log; \
	else echo "FAIL DPI layer compiles as C and C++" >> $(BUILD)/dpi.log; fi
	@if verilator --binary -Wall -Wno-DECLFILENAME --Mdir $(DPI_DIR) -o scw_dpi_smoke scw_dpi_smoke.sv \
	  $(abspath $(DPI_SRC)) -CFLAGS "-O1 -I$(abspath .) -I$(abspath $(PROFILES))" > $(BUILD)/dpi_build.out 2>&1; \
	then $(DPI_DIR)/scw_dpi_smoke | grep -E '^(PASS|FAIL)' >> $(BUILD)/dpi.log || \
	  echo "FAIL DPI smoke: no result" >> $(BUILD)/dpi.log; \
	else echo "FAIL DPI smoke: build failed, see dpi_build.out" >> $(BUILD)/dpi.log; fi
	@cat $(BUILD)/dpi.log

# ------------------------------------------------------------------------------
# Release 1.0 values, recorded outside the test runs
# ------------------------------------------------------------------------------

# The release model is taken from the repository history and test_release is
# built against it to write the values that the test compares with.
RELEASE_COMMIT := e66f659
RELEASE_DIR    := $(abspath $(BUILD)/release)

release-values: | $(BUILD)
	rm -rf $(RELEASE_DIR)
	mkdir -p $(RELEASE_DIR)
	git -C ../.. archive $(RELEASE_COMMIT) dv/model sw | tar -x -C $(RELEASE_DIR)
	$(MAKE) -C $(RELEASE_DIR)/dv/model BUILD=$(RELEASE_DIR)/lib PROFILES=$(RELEASE_DIR)/sw \
	  $(RELEASE_DIR)/lib/libscw_model.a
	$(CC) $(CFLAGS) -I$(RELEASE_DIR)/dv/model -I$(RELEASE_DIR)/sw -o $(RELEASE_DIR)/test_release \
	  test_release.c $(RELEASE_DIR)/lib/libscw_model.a -lm
	{ echo "# Memory-2 results of the release 1.0 model (commit $(RELEASE_COMMIT)), one value a line"; \
	  echo "# Generated by make -C dv/model release-values, which runs test_release --record"; \
	  echo "# against that model"; \
	  $(RELEASE_DIR)/test_release --record | grep ' 0x'; } > ../tests/cases/model_release.txt

clean:
	rm -rf $(BUILD)
