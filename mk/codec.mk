# Codec tests

CODEC_BUILD := $(BUILD)/codec
CODEC_CPP_DIR := dv/cpp/codec
CODEC_CPP := $(CODEC_CPP_DIR)/zf_codec.cpp
CODEC_CPP_HDR := $(CODEC_CPP_DIR)/zf_codec.h $(CODEC_CPP_DIR)/zf_codec_gen.h
CODEC_RTL_F := rtl/codec.f
CODEC_CHECKERS_F := rtl/codec_checkers.f
CODEC_DV_SV := dv/formal/codec/zf_codec_roundtrip_harness.sv \
  dv/formal/codec/zf_codec_roundtrip_checker.sv \
  dv/formal/codec/zf_codec_roundtrip_bind.sv \
  dv/unit/codec/zf_codec_tb.sv
CODEC_TB_BIN := $(CODEC_BUILD)/obj/Vzf_codec_tb
CODEC_SEED ?= 1
CODEC_JOBS ?= 2
CODEC_SBY_JOBS ?= size roundtrip_head8 roundtrip_head4_fixed20

# Bind the design's own checkers when their list exists
CODEC_VFLAGS := --cc --exe --build -j $(CODEC_JOBS) --assert --x-assign unique --x-initial unique \
  -Wno-fatal --top-module zf_codec_tb -Mdir $(CODEC_BUILD)/obj \
  -CFLAGS "$(CXXFLAGS) -I$(CURDIR)/$(CODEC_CPP_DIR)" \
  -f $(CODEC_RTL_F) $(if $(wildcard $(CODEC_CHECKERS_F)),-f $(CODEC_CHECKERS_F))

$(CODEC_BUILD)/zf_codec_selftest: $(CODEC_CPP_DIR)/zf_codec_selftest.cpp $(CODEC_CPP) $(CODEC_CPP_HDR)
	@mkdir -p $(@D)
	$(CXX) $(CXXFLAGS) -Wall -Wextra -o $@ $(CODEC_CPP_DIR)/zf_codec_selftest.cpp $(CODEC_CPP)

$(CODEC_TB_BIN): dv/unit/codec/tb_codec.cpp $(CODEC_CPP) $(CODEC_CPP_HDR) $(CODEC_DV_SV) \
  $(CODEC_RTL_F) $(wildcard $(CODEC_CHECKERS_F)) \
  $(shell cat $(CODEC_RTL_F) $(CODEC_CHECKERS_F) 2>/dev/null | grep -E '\.s?v$$')
	@mkdir -p $(CODEC_BUILD)
	$(VERILATOR) $(CODEC_VFLAGS) $(CODEC_DV_SV) dv/unit/codec/tb_codec.cpp \
	  $(CURDIR)/$(CODEC_CPP) -o Vzf_codec_tb > $(CODEC_BUILD)/verilate.log 2>&1 \
	  || { tail -30 $(CODEC_BUILD)/verilate.log; exit 1; }

.PHONY: codec-selftest-bin codec-tb-bin test-codec formal-codec
codec-selftest-bin: $(CODEC_BUILD)/zf_codec_selftest
codec-tb-bin: $(CODEC_TB_BIN)

# Run both parts and add up their counts; a part that cannot run counts as failed
test-codec:
	@mkdir -p $(CODEC_BUILD)
	@passed=0; failed=0; \
	add() { line=$$(grep -E "^$$1: [0-9]+ passed, [0-9]+ failed$$" $$2 | tail -1); \
	  if [ -n "$$line" ]; then \
	    passed=$$((passed + $$(echo "$$line" | sed -E 's/.*: ([0-9]+) passed.*/\1/'))); \
	    failed=$$((failed + $$(echo "$$line" | sed -E 's/.* ([0-9]+) failed$$/\1/'))); \
	  else failed=$$((failed + 1)); echo "codec: $$3 gave no result"; fi; }; \
	echo "codec: building the reference codec self-test"; \
	if $(MAKE) --no-print-directory codec-selftest-bin; then \
	  $(CODEC_BUILD)/zf_codec_selftest > $(CODEC_BUILD)/selftest.log 2>&1; \
	  tail -3 $(CODEC_BUILD)/selftest.log; \
	else : > $(CODEC_BUILD)/selftest.log; fi; \
	add codec-selftest $(CODEC_BUILD)/selftest.log "self-test"; \
	echo "codec: building the unit testbench"; \
	if [ ! -f $(CODEC_RTL_F) ]; then \
	  echo "codec: $(CODEC_RTL_F) is missing"; : > $(CODEC_BUILD)/unit.log; \
	elif $(MAKE) --no-print-directory codec-tb-bin; then \
	  echo "codec: running the unit testbench"; \
	  timeout 300 $(CODEC_TB_BIN) +verilator+rand+reset+2 +verilator+seed+$(CODEC_SEED) \
	    +seed=$(CODEC_SEED) +failures=$(CODEC_BUILD)/failures.txt 2>&1 | tee $(CODEC_BUILD)/unit.log \
	    | grep -v '^codec: [0-9]* passed'; \
	else : > $(CODEC_BUILD)/unit.log; fi; \
	add codec $(CODEC_BUILD)/unit.log "unit testbench"; \
	echo "codec: $$passed passed, $$failed failed"; \
	test $$failed -eq 0

# Every proof must end in PASS; FAIL, ERROR, UNKNOWN and TIMEOUT fail the target
CODEC_PROOFS := $(addprefix codec-proof-,$(CODEC_SBY_JOBS))
.PHONY: $(CODEC_PROOFS)

formal-codec: $(CODEC_PROOFS)
	@echo "formal-codec: $(words $(CODEC_PROOFS)) proofs passed"

$(CODEC_PROOFS): codec-proof-%:
	@mkdir -p $(CODEC_BUILD)/formal
	@echo "codec: proof $* started"
	@sby -f -d $(CODEC_BUILD)/formal/$* dv/formal/codec/$*.sby > $(CODEC_BUILD)/formal/$*.log 2>&1; \
	rc=$$?; grep -E "summary: (Elapsed clock|engine)|DONE" $(CODEC_BUILD)/formal/$*.log | sed 's/^SBY [0-9:]* //'; \
	if [ $$rc -ne 0 ] || ! grep -q "DONE (PASS" $(CODEC_BUILD)/formal/$*.log; then \
	  echo "codec: proof $* did not pass"; exit 1; fi

TEST_TARGETS += test-codec
FORMAL_TARGETS += formal-codec
