# Murphi models of the read cache protocol, run outside CI (needs the rumur package).

RUMUR ?= rumur
CC ?= cc
CFLAGS ?= -O2 -mcx16
THREADS ?= 2
BUILD ?= ../build/model

MODELS = rc_msg rc_pipe rc_pipe_mshr1

.PHONY: model clean
.SECONDARY:
model: $(addprefix $(BUILD)/,$(addsuffix .log,$(MODELS)))
	@for m in $(MODELS); do printf '%-16s ' $$m; grep -E 'states,' $(BUILD)/$$m.log; done

$(BUILD)/rc_pipe_mshr1.m: rc_pipe.m
	@mkdir -p $(BUILD)
	sed 's/NumMshrs: 2;/NumMshrs: 1;/' $< > $@

$(BUILD)/%.m: %.m
	@mkdir -p $(BUILD)
	cp $< $@

$(BUILD)/%.c: $(BUILD)/%.m
	$(RUMUR) --output $@ $<

$(BUILD)/%: $(BUILD)/%.c
	$(CC) $(CFLAGS) -o $@ $< -lpthread

# A model that finds an error or runs past five minutes fails the target.
$(BUILD)/%.log: $(BUILD)/%
	timeout 300 $< --threads $(THREADS) > $@ 2>&1 || { tail -40 $@; exit 1; }
	grep -q 'No error found' $@ || { tail -40 $@; exit 1; }

clean:
	rm -rf $(BUILD)
