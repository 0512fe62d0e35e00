# Murphi models, run outside CI

MODEL_BUILD := build/model
MODEL_NAMES := line_protocol tag_pipeline
MODEL_BINS := $(addprefix $(MODEL_BUILD)/,$(MODEL_NAMES))

.PHONY: model
model: $(MODEL_BINS)
	@for m in $(MODEL_BINS); do echo "== $$m"; $$m || exit 1; done

$(MODEL_BUILD)/%.c: model/%.m
	@mkdir -p $(MODEL_BUILD)
	rumur $< --output $@

$(MODEL_BINS): $(MODEL_BUILD)/%: $(MODEL_BUILD)/%.c
	cc -O2 -mcx16 -o $@ $< -lpthread
