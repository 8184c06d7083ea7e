# MURPHI MODELS
MODEL_SOURCES := $(wildcard model/*.m)
MODEL_BUILD := build/models
MODEL_SECONDS := 300

.PHONY: model
model:
	@mkdir -p $(MODEL_BUILD)
	@for source in $(MODEL_SOURCES); do \
	  name=$$(basename $$source .m); \
	  rumur --deadlock-detection stuck --output $(MODEL_BUILD)/$$name.c $$source || exit 1; \
	  cc -O2 -mcx16 -o $(MODEL_BUILD)/$$name $(MODEL_BUILD)/$$name.c -lpthread 2> $(MODEL_BUILD)/$$name.cc.log \
	    || { cat $(MODEL_BUILD)/$$name.cc.log; exit 1; }; \
	  start=$$(date +%s); \
	  timeout $(MODEL_SECONDS) $(MODEL_BUILD)/$$name > $(MODEL_BUILD)/$$name.log 2>&1; \
	  status=$$?; \
	  seconds=$$(( $$(date +%s) - start )); \
	  if [ $$status -ne 0 ]; then \
	    tail -n 60 $(MODEL_BUILD)/$$name.log; \
	    echo "$$name: FAILED (status $$status, $$seconds s, limit $(MODEL_SECONDS) s)"; \
	    exit 1; \
	  fi; \
	  echo "$$name: passed, $$(grep -o '[0-9]* states' $(MODEL_BUILD)/$$name.log | tail -n 1), $$seconds s"; \
	done
