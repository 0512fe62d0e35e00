# Murphi models, run outside CI

MODEL_BUILD := build/model
MODEL_NAMES := line_protocol tag_pipeline tag_pipeline_inval
MODEL_BINS := $(addprefix $(MODEL_BUILD)/,$(MODEL_NAMES))

.PHONY: model
model: $(MODEL_BINS)
	@for m in $(MODEL_BINS); do echo "== $$m"; $$m || exit 1; done

$(MODEL_BUILD)/%.c: model/%.m
	@mkdir -p $(MODEL_BUILD)
	rumur $< --output $@

# The tag pipeline again with one texel cache invalidate per run, at 4 sub-passes
# a run so that it stays within five minutes
$(MODEL_BUILD)/tag_pipeline_inval.c: model/tag_pipeline.m
	@mkdir -p $(MODEL_BUILD)
	sed -e 's/^  NSUB: 5;/  NSUB: 4;/' -e 's/^  INVALS: 0;/  INVALS: 1;/' $< > $(MODEL_BUILD)/tag_pipeline_inval.m
	grep -q '^  NSUB: 4;' $(MODEL_BUILD)/tag_pipeline_inval.m
	grep -q '^  INVALS: 1;' $(MODEL_BUILD)/tag_pipeline_inval.m
	rumur $(MODEL_BUILD)/tag_pipeline_inval.m --output $@

$(MODEL_BINS): $(MODEL_BUILD)/%: $(MODEL_BUILD)/%.c
	cc -O2 -mcx16 -o $@ $< -lpthread
