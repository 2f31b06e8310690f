# ==============================================================================
# Makefile
# Builds and runs the reference profile checker
# ==============================================================================

CC      := gcc
CFLAGS  := -O2 -std=c99 -Wall -Wextra -pedantic
BUILD   := ../build/profiles

.PHONY: check clean

check: $(BUILD)/profile_check
	$(BUILD)/profile_check

$(BUILD)/profile_check: profile_check.c scw_profiles.h | $(BUILD)
	$(CC) $(CFLAGS) -o $@ profile_check.c

$(BUILD):
	mkdir -p $@

clean:
	rm -rf $(BUILD)
