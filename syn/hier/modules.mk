# One Yosys run per unique module (make -f modules.mk -j N MODULES=... OUT=...)

NETLISTS = $(patsubst %,$(OUT)/%.v,$(MODULES))

.PHONY: all
all: $(NETLISTS)

$(OUT)/%.v: $(OUT)/../elab.il
	SYN_MODULE=$* SYN_OUT=$(OUT) SYN_ELAB=$(OUT)/../elab.il \
	  yosys -q -l $(OUT)/$*.log -c $(SYN_DIR)/hier/unit.tcl > /dev/null
	@grep -m1 'cells$$' $(OUT)/$*.stat | awk '{print "$*:", $$1, "cells"}'
