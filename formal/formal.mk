# SymbiYosys proofs, each run in its own folder under $(BUILD)/formal
FORMAL_DIR = $(BUILD)/formal
FORMAL_PROOFS := prot_log reg_apb comp_bank pwm_guard pwm_duty
# The wall-clock guard only ends a hung solver, and a proof it stops fails.
# The slowest proof, pwm_guard, took 741 s of make formal with the machine
# loaded to five times its cores (all five took 124 s in the last CI run),
# so the guard sits far above that and the engine decides.
FORMAL_TIMEOUT ?= 3600

.PHONY: formal $(FORMAL_PROOFS:%=formal-%)

formal: $(FORMAL_PROOFS:%=formal-%)
	@fail=0; for p in $(FORMAL_PROOFS); do \
	  s=$$(cat $(FORMAL_DIR)/$$p.status 2>/dev/null || echo "no result"); \
	  mode=$$(sed -n 's/^mode *//p' formal/$$p.sby); depth=$$(sed -n 's/^depth *//p' formal/$$p.sby); \
	  wall=$$(cat $(FORMAL_DIR)/$$p.seconds 2>/dev/null || echo "?"); \
	  echo "formal $$p: $$s ($$mode$${depth:+, depth $$depth}, $$wall s)"; [ "$$s" = PASS ] || fail=1; \
	done; exit $$fail

# The guard runs at reduced widths: the include is rewritten from the shipped
# one, and a pattern that no longer matches fails the target.
FORMAL_SMALL_WIDTHS := LVR_TON_W=14 LVR_PER_W=5 LVR_GUARD_W=10 LVR_CAP_W=10

$(FORMAL_DIR)/small/lvr_params.vh: rtl/include/lvr_params.vh
	mkdir -p $(dir $@)
	cp $< $@.tmp
	for w in $(FORMAL_SMALL_WIDTHS); do \
	  name=$${w%=*}; value=$${w#*=}; \
	  grep -q "^localparam integer $$name = [0-9]*;" $@.tmp || { echo "formal: $$name not found"; exit 1; }; \
	  sed -i "s/^localparam integer $$name = [0-9]*;/localparam integer $$name = $$value;/" $@.tmp; \
	done
	mv $@.tmp $@

formal-pwm_guard formal-pwm_duty: $(FORMAL_DIR)/small/lvr_params.vh

# A proof that fails, times out or does not decide leaves no PASS status
$(FORMAL_PROOFS:%=formal-%): formal-%:
	mkdir -p $(FORMAL_DIR)
	rm -f $(FORMAL_DIR)/$*.status $(FORMAL_DIR)/$*.seconds
	sed 's#@FORMAL_DIR@#$(FORMAL_DIR)#g' formal/$*.sby > $(FORMAL_DIR)/$*.sby
	-start=$$(date +%s); \
	  timeout $(FORMAL_TIMEOUT) sby -f -d $(FORMAL_DIR)/$* $(FORMAL_DIR)/$*.sby \
	  > $(FORMAL_DIR)/$*.log 2>&1; \
	  rc=$$?; echo $$(( $$(date +%s) - start )) > $(FORMAL_DIR)/$*.seconds; \
	  if [ $$rc -eq 0 ] && grep -q "DONE (PASS" $(FORMAL_DIR)/$*.log; then \
	    echo PASS > $(FORMAL_DIR)/$*.status; \
	  elif [ $$rc -eq 124 ]; then \
	    echo "FAIL (stopped by the $(FORMAL_TIMEOUT) s wall-clock guard)" > $(FORMAL_DIR)/$*.status; \
	  else echo "FAIL (sby status $$rc)" > $(FORMAL_DIR)/$*.status; tail -5 $(FORMAL_DIR)/$*.log; fi
