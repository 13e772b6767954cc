# Protocol models of the read port, run outside CI. Each model must finish
# without an error; rumur's own exit status decides.

BUILD ?= ../../build/model
CFLAGS := -std=c11 -O2 -mcx16
MODELS := read_protocol

.PHONY: all
all: $(addprefix $(BUILD)/,$(addsuffix .ok,$(MODELS)))

$(BUILD)/%.c: %.m
	@mkdir -p $(BUILD)
	rumur --output $@ $<

$(BUILD)/%: $(BUILD)/%.c
	$(CC) $(CFLAGS) -o $@ $< -lpthread

$(BUILD)/%.ok: $(BUILD)/%
	./$< > $(BUILD)/$*.log 2>&1 || (tail -40 $(BUILD)/$*.log; exit 1)
	grep -q "No error found" $(BUILD)/$*.log
	@touch $@
