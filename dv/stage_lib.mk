# STAGE LIBRARY
# Verilator repeats the scheduled code of every concurrent assertion for each
# instance, so a flat top carried 16 copies of pra_stage and 128 of
# pra_asort. Each stage is therefore verilated once with --lib-create, and the
# tops see it through the generated DPI wrapper renamed to pra_stage. The
# --hierarchical flow of Verilator 5.052 cannot be used instead because it
# stops with an internal error on struct type parameters.
#
# $(call stage_library,folder,flags,make flags) builds the library in the
# folder. The Verilator flags must match those of the model that links it.
STAGE_FILELIST := rtl/pra_inline.f
STAGE_RTL := $(shell sed -e 's/[[:space:]]*\#.*//' $(STAGE_FILELIST))

# Checkers bound into the stage, for the properties that the walker proof
# holds beyond the walker's own assertions
STAGE_SVA := dv/formal/sva/pra_asort_walk_sva.sv dv/formal/sva/pra_asort_walk_bind.sv

define stage_library
$(1)/Vpra_stage_lib.mk: $$(STAGE_RTL) $$(STAGE_FILELIST) $$(STAGE_SVA)
	@mkdir -p $$(@D)
	$$(VERILATOR) --cc --lib-create pra_stage_lib $(2) -f $$(STAGE_FILELIST) $$(STAGE_SVA) \
	  --top-module pra_stage --prefix Vpra_stage_lib -Mdir $(1) > $(1)/verilate.log 2>&1 \
	  || { tail -30 $(1)/verilate.log; exit 1; }

# The wrapper takes the parameter list of rtl/pra_stage.sv, so pra_engine
# instantiates it unchanged, and it stops the build if a top gives the stage
# another configuration than the one the library was built with.
$(1)/pra_stage.sv: $(1)/Vpra_stage_lib.mk rtl/pra_stage.sv dv/stage_cfg_check.svh
	@sed -n '/^module pra_stage #(/,/^) ($$$$/p' rtl/pra_stage.sv > $(1)/stage_header.sv
	@grep -q '^) ($$$$' $(1)/stage_header.sv || { echo "no parameter list in rtl/pra_stage.sv"; exit 1; }
	@awk -v header=$(1)/stage_header.sv -v check=dv/stage_cfg_check.svh ' \
	  /^module pra_stage_lib \(/ { while ((getline line < header) > 0) print line; next } \
	  /^endmodule/ { while ((getline line < check) > 0) print line } \
	  { sub(/-module "pra_stage_lib"/, "-module \"pra_stage\""); print }' \
	  $(1)/pra_stage_lib.sv > $$@

$(1)/libpra_stage_lib.a: $(1)/Vpra_stage_lib.mk
	@$$(MAKE) --no-print-directory $$(NESTED_MAKE_JOBS) -C $(1) -f Vpra_stage_lib.mk \
	  $(3) libpra_stage_lib.a > $(1)/build.log 2>&1 \
	  || { grep -m 20 -A6 'error' $(1)/build.log; exit 1; }
endef
