ROOT     := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/..)
COV_DATA ?= $(ROOT)/build/cov

.PHONY: coverage

# Merges and checks the data files that make test wrote, so make test must run first
coverage:
	$(ROOT)/dv/scripts/cov_report.sh $(ROOT) $(COV_DATA)
