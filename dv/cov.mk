ROOT     := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/..)
COV_DATA ?= $(ROOT)/build/cov

.PHONY: coverage coverage-rfc coverage-mc

# Merges and checks the data files that make test and make test-mc wrote, so both must run
# first. Both blocks are reported even when the first one fails.
coverage:
	status=0; \
	$(ROOT)/dv/scripts/cov_report.sh $(ROOT) $(COV_DATA) rfc || status=1; \
	$(ROOT)/dv/scripts/cov_report.sh $(ROOT) $(COV_DATA) mc || status=1; \
	exit $$status

coverage-rfc:
	$(ROOT)/dv/scripts/cov_report.sh $(ROOT) $(COV_DATA) rfc

coverage-mc:
	$(ROOT)/dv/scripts/cov_report.sh $(ROOT) $(COV_DATA) mc
