VCOV ?= $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/..)/build/vcov
VTOP ?= $(VCOV)

include $(dir $(lastword $(MAKEFILE_LIST)))tb.mk

COV_BUILDS ?= small large
COV_LISTS  ?= life_tests.list

.PHONY: cov-build cov-run cov-report

cov-build: $(foreach build,$(COV_BUILDS),$(VCOV)/$(build)/cov/Vpdl_tb)

$(VCOV)/%/cov/Vpdl_tb: $(RTL_PKG) $(RTL_UNITS) $(TB_DEPS)
	mkdir -p $(VCOV)/$*/cov
	cd $(ROOT) && $(VERILATOR) $(VFLAGS) --coverage-user +define+PDL_COVERAGE $(define_$*) \
		-Mdir $(VCOV)/$*/cov/obj -o ../Vpdl_tb $(call RTL_FILES,$*) $(TB_SOURCES) \
		> $(VCOV)/$*/cov/build.log 2>&1 || { tail -40 $(VCOV)/$*/cov/build.log; exit 1; }

# Each listed test writes its own data file; a test that fails still counts
# for coverage, and run_top_tests.sh is where pass and fail are decided.
cov-run: cov-build $(foreach build,$(COV_BUILDS),$(VCOV)/content/$(build)/mandelbrot_10.yuv)
	rm -f $(VCOV)/*/cov/*.dat
	cat $(addprefix $(ROOT)/dv/tests/,$(COV_LISTS)) | \
	while read -r build test seed budget status reason; do \
	  case "$$build" in ''|'#'*) continue ;; esac; \
	  case " $(COV_BUILDS) " in *" $$build "*) ;; *) continue ;; esac; \
	  echo "$$build $$test $$seed $$budget"; \
	done | xargs -P $(JOBS) -L 1 sh -c '$(VCOV)/$$0/cov/Vpdl_tb +test=$$1 +verilator+seed+$$2 \
	  +verilator+rand+reset+2 +budget=$$3 +content=$(VCOV)/content/$$0 \
	  +verilator+coverage+file+$(VCOV)/$$0/cov/$$1.dat > $(VCOV)/$$0/cov/$$1.log 2>&1; \
	  grep -h "^TEST " $(VCOV)/$$0/cov/$$1.log || echo "TEST $$1 $$0 no result"'

# Covergroup bins over every listed test: make -f dv/cov.mk cov-report
cov-report: cov-run
	verilator_coverage --write $(VCOV)/coverage.dat \
		$(foreach build,$(COV_BUILDS),$(VCOV)/$(build)/cov/*.dat)
	$(ROOT)/dv/scripts/cov_summary.sh $(VCOV)/coverage.dat | tee $(VCOV)/coverage.txt
