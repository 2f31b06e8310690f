# ============================================================================
# bench.mk : build options shared by every testbench
# ============================================================================

ifndef SCW_BENCH_FLAGS

BENCH_HOME := $(abspath $(dir $(lastword $(MAKEFILE_LIST))))
BENCH_JOBS ?= $(shell nproc)

# Every bench counts lines, branches and cover points, so the build that
# make test runs also gives the data of make coverage. Each run moves its
# coverage.dat to SCW_COVERAGE_DIR when that is set.
#
# Each generated C++ file is compiled on its own (--output-groups 0). With
# the default of one group per build job, a one-line fault in a mutant copy
# changed a whole group, which then missed the compiler cache, and the
# largest group of the top-level testbench held the build on one core.
SCW_BENCH_FLAGS := --coverage-line --coverage-user --build-jobs $(BENCH_JOBS) --output-groups 0 \
                   $(BENCH_HOME)/scw_coverage_file.cpp

# ----------------------------------------------------------------------------
# Compiler cache
# ----------------------------------------------------------------------------
# The cache folder is inherited from the calling make, so that the mutant
# copies hit the objects of the main tree. Paths under the base folder are
# hashed relative to the working folder for the same reason.
ifneq ($(shell command -v ccache),)
export OBJCACHE          ?= ccache
export CCACHE_DIR        ?= $(abspath $(BENCH_HOME)/../../build/ccache)
export CCACHE_BASEDIR    ?= $(abspath $(BENCH_HOME)/../..)
export CCACHE_NOHASHDIR  ?= 1
export CCACHE_SLOPPINESS ?= pch_defines,time_macros,include_file_mtime,include_file_ctime
export CCACHE_MAXSIZE    ?= 5G
endif

endif
