# ============================================================================
# Makefile : Murphi models of the profile switch protocol
# ============================================================================

SHELL       := /bin/bash
.SHELLFLAGS := -eo pipefail -c
BUILD       ?= $(abspath ../../build)/murphi
THREADS     ?= 2
LIMIT       ?= 300

export BUILD THREADS LIMIT

.PHONY: check counterexamples all clean

# ----------------------------------------------------------------------------
# Model sets from cases.txt
# ----------------------------------------------------------------------------
# check runs both models as the specification reads, and counterexamples
# replays every counterexample, each of which must stop on its own error.
check:
	@$(call run_set,check)

counterexamples:
	@$(call run_set,counter)

all: check counterexamples

clean:
	rm -rf $(BUILD)

define run_set
passed=0; failed=0; \
while read -r set model tag overrides expected; do \
  [ "$$set" = "$(1)" ] || continue; \
  [ "$$overrides" = "-" ] && overrides=""; \
  [ "$$expected" = "-" ] && expected=""; \
  if ./run_model.sh "$$model" "$$tag" "$$overrides" "$$expected"; then \
    passed=$$((passed + 1)); \
  else \
    failed=$$((failed + 1)); \
  fi; \
done < <(grep -v '^#' cases.txt); \
echo "$$passed passed, $$failed failed"; \
[ "$$passed" -gt 0 ] && [ "$$failed" -eq 0 ]
endef
