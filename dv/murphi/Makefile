# Murphi protocol models, checked with rumur

BUILD  ?= ../../build/murphi
MODELS := message order_pipeline
CC     ?= cc

.PHONY: all $(MODELS)

all: $(MODELS)

# Generate with a signed 16-bit value type, because the models subtract
# sequence numbers
$(MODELS):
	@mkdir -p $(BUILD)
	@echo "model: $@"
	rumur --value-type int16_t $@.m --output $(BUILD)/$@.c
	$(CC) -O2 -mcx16 -o $(BUILD)/$@ $(BUILD)/$@.c -lpthread
	timeout 300 $(BUILD)/$@ > $(BUILD)/$@.log 2>&1; status=$$?; \
	  tail -n 4 $(BUILD)/$@.log; \
	  grep -q "No error found" $(BUILD)/$@.log || { echo "model: $@ failed (exit $$status)"; exit 1; }
