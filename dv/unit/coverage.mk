# With COV_DIR set, the build takes line and user coverage and each size writes its own file.
# The instrumented C++ is compiled without optimization, because its compile time dominates.
ifdef COV_DIR
BUILD := $(COV_DIR)
VFLAGS += --coverage-line --coverage-user -j 2 -CFLAGS -O0 \
	-MAKEFLAGS "OPT_FAST=-O0 OPT_SLOW=-O0 OPT_GLOBAL=-O0"
COV_RUN = +verilator+coverage+file+$(BUILD)/$(1).dat
endif
