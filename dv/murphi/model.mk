# MURPHI MODELS

MURPHI_DIR := dv/murphi
MURPHI_BUILD := build/murphi
MURPHI_CFLAGS := -O2 -mcx16
MURPHI_TIMEOUT := 300

# run name, model, constant overrides
MURPHI_RUNS := \
  protocol:protocol: \
  protocol_one_line:protocol:ADDR_COUNT=1,TOTAL_REQUESTS=3,READ_ONCE=true,WRITE_NO_SNOOP=true \
  protocol_one_pointer:protocol:POINTER_COUNT=1 \
  protocol_no_allocate:protocol:ADDR_COUNT=1,TOTAL_REQUESTS=2,READ_ONCE=true,WRITE_NO_SNOOP=true,NO_ALLOCATE=true \
  protocol_prefetch:protocol:PREFETCH=true,HOST_COUNT=2,READ_ONCE=true,WRITE_NO_SNOOP=true \
  protocol_prefetch_one_line:protocol:PREFETCH=true,ADDR_COUNT=1,TOTAL_REQUESTS=3,READ_ONCE=true,WRITE_NO_SNOOP=true,NO_ALLOCATE=true \
  pipeline:pipeline: \
  pipeline_one_way:pipeline:WAY_COUNT=1,MAINTENANCE=true

.PHONY: model

model:
	@command -v rumur > /dev/null || { echo "model: rumur is not installed (Debian package rumur)"; exit 1; }
	@mkdir -p $(MURPHI_BUILD)
	@status=0; \
	for run in $(MURPHI_RUNS); do \
	  name=$${run%%:*}; rest=$${run#*:}; model=$${rest%%:*}; overrides=$${rest#*:}; \
	  cp $(MURPHI_DIR)/$$model.m $(MURPHI_BUILD)/$$name.m; \
	  for pair in $$(echo $$overrides | tr ',' ' '); do \
	    sed -i "s/^  $${pair%%=*}: .*;/  $${pair%%=*}: $${pair#*=};/" $(MURPHI_BUILD)/$$name.m; \
	  done; \
	  rumur --output $(MURPHI_BUILD)/$$name.c $(MURPHI_BUILD)/$$name.m || exit 1; \
	  cc $(MURPHI_CFLAGS) -o $(MURPHI_BUILD)/$$name $(MURPHI_BUILD)/$$name.c -lpthread || exit 1; \
	  start=$$(date +%s); \
	  timeout $(MURPHI_TIMEOUT) $(MURPHI_BUILD)/$$name > $(MURPHI_BUILD)/$$name.log 2>&1; code=$$?; \
	  seconds=$$(( $$(date +%s) - start )); \
	  states=$$(grep -o '[0-9]* states, [0-9]* rules fired' $(MURPHI_BUILD)/$$name.log | tail -1); \
	  if [ $$code -eq 0 ] && grep -q 'No error found' $(MURPHI_BUILD)/$$name.log; then \
	    echo "model: $$name passed, $$states, $$seconds s"; \
	  elif [ $$code -eq 124 ]; then \
	    echo "model: $$name did not complete within $(MURPHI_TIMEOUT) s"; status=1; \
	  else \
	    echo "model: $$name failed, see $(MURPHI_BUILD)/$$name.log"; status=1; \
	  fi; \
	done; \
	exit $$status
