FORMAL_SRC := $(CURDIR)/dv/formal
FORMAL_DIR ?= $(BUILD)/formal
FORMAL_JOBS ?= 4
FORMAL_TIMEOUT ?= 900
FORMAL_PROOFS := kc_fifo.depth4 kc_fifo.depth3 kc_seq_fifo2 kc_seq_arb.prove kc_seq_arb.prove_qr kc_sched.small kc_sched.bmc \
  kc_seq.bmc kc_seq.prove kc_seq.prove_d4 kc_seq.prove_d2 kc_seq.prove_d1 \
  kc_qr_seq_board.prove kc_qr_seq_board.cover kc_ram_1r1w.prove kc_ram_1r1w.cover \
  kc_qr_rstore.rows kc_qr_rstore.exponent kc_qr_rstore.cover kc_qr_back.prove kc_qr_back.cover \
  kc_qr_rstore.outcome kc_qr_rstore_exp.prove kc_qr_rstore_exp.cover kc_qr_sched.prove kc_qr_sched.cover

# the scheduler's unbounded proof runs on a copy of the package with fewer tags and frames
FORMAL_SMALL_PKG := $(FORMAL_DIR)/small/kc_pkg.sv
FORMAL_SMALL_SIZES := NumTags=12 MaxTagsPerClient=8 NumFrames=4
export FORMAL_SMALL_PKG

# the QR scheduler's proofs run on copies of both packages with fewer slots, ring entries, tags
# and open records
FORMAL_QR_SMALL_PKG := $(FORMAL_DIR)/qr_small/kc_pkg.sv
FORMAL_QR_SMALL_QR_PKG := $(FORMAL_DIR)/qr_small/kc_qr_pkg.sv
FORMAL_QR_SMALL_SIZES := NumSlots=4 RingIdxW=3
FORMAL_QR_SMALL_QR_SIZES := QrNumTags=10 QrMaxTagsPerClient=4 QrRecLimit=4
export FORMAL_QR_SMALL_PKG FORMAL_QR_SMALL_QR_PKG

.PHONY: formal $(addprefix formal-,$(FORMAL_PROOFS)) $(FORMAL_SMALL_PKG) $(FORMAL_QR_SMALL_PKG) \
  $(FORMAL_QR_SMALL_QR_PKG)

formal:
	@mkdir -p $(FORMAL_DIR) && rm -f $(FORMAL_DIR)/*.result
	@$(MAKE) --no-print-directory -j$(FORMAL_JOBS) $(addprefix formal-,$(FORMAL_PROOFS))
	@cat $(addprefix $(FORMAL_DIR)/,$(addsuffix .result,$(FORMAL_PROOFS)))
	@! grep -L ' PASS ' $(addprefix $(FORMAL_DIR)/,$(addsuffix .result,$(FORMAL_PROOFS))) | grep -q .

# copy a package with some of its sizes replaced: source, target, name=value list
formal_resize = mkdir -p $(dir $(2)) && cp $(1) $(2).tmp && \
  for size in $(3); do \
    name=$${size%%=*}; value=$${size\#*=}; \
    grep -q "int unsigned $$name = [0-9]*;" $(2).tmp || \
      { echo "formal: no $$name in $(notdir $(1))"; exit 1; }; \
    sed -i "s/\(int unsigned $$name = \)[0-9]*;/\1$$value;/" $(2).tmp; \
  done && mv $(2).tmp $(2)

$(FORMAL_SMALL_PKG): $(CURDIR)/rtl/kc_pkg.sv
	@$(call formal_resize,$<,$@,$(FORMAL_SMALL_SIZES))

$(FORMAL_QR_SMALL_PKG): $(CURDIR)/rtl/kc_pkg.sv
	@$(call formal_resize,$<,$@,$(FORMAL_QR_SMALL_SIZES))

$(FORMAL_QR_SMALL_QR_PKG): $(CURDIR)/rtl/kc_qr_pkg.sv
	@$(call formal_resize,$<,$@,$(FORMAL_QR_SMALL_QR_SIZES))

formal-kc_sched.small: $(FORMAL_SMALL_PKG)
formal-kc_qr_sched.prove formal-kc_qr_sched.cover: $(FORMAL_QR_SMALL_PKG) $(FORMAL_QR_SMALL_QR_PKG)

# a proof name is the .sby file, then the task after a dot
$(addprefix formal-,$(FORMAL_PROOFS)): formal-%:
	@mkdir -p $(FORMAL_DIR)
	@name=$*; file=$${name%%.*}; task=$${name#$$file}; task=$${task#.}; start=$$(date +%s); \
	  cd $(FORMAL_SRC) && timeout $(FORMAL_TIMEOUT) sby -f -d $(FORMAL_DIR)/$* $$file.sby $$task \
	    > $(FORMAL_DIR)/$*.log 2>&1; \
	  status=$$(cut -d' ' -f1 $(FORMAL_DIR)/$*/status 2>/dev/null); \
	  [ -n "$$status" ] || status=TIMEOUT; \
	  mode=$$(sed -n 's/^mode //p' $(FORMAL_DIR)/$*/config.sby); \
	  depth=$$(sed -n 's/^depth //p' $(FORMAL_DIR)/$*/config.sby); \
	  case $$mode in bmc|cover) ;; *) depth=unbounded ;; esac; \
	  printf '%-24s %-6s %-10s %-5s %5ss\n' $* $$mode $$depth $$status $$(( $$(date +%s) - start )) \
	    > $(FORMAL_DIR)/$*.result
