# Every self-checking test of the project: unit testbenches, then the top level on both builds.

ROOT := $(abspath ..)
JOBS ?= 2

.PHONY: test unit top model-selftest pack regs loc rc coverage

# The top level first, because its model builds and longest runs set the length of the run
test: top unit

unit: model-selftest pack regs loc rc

model-selftest:
	$(MAKE) -C unit/model run JOBS=$(JOBS)

pack:
	$(MAKE) -C unit/pack run JOBS=$(JOBS)

regs:
	$(MAKE) -C unit/regs test JOBS=$(JOBS)

loc:
	$(MAKE) -C unit/loc test JOBS=$(JOBS)

rc:
	$(MAKE) -C unit/rc test JOBS=$(JOBS)

top:
	$(MAKE) -C $(ROOT) -f dv/tb.mk top-test JOBS=$(JOBS)

# Line, branch and covergroup coverage of the runs of test
coverage:
	$(MAKE) -C $(ROOT) -f dv/cov.mk coverage
