# Murphi models, run outside CI

MODEL_BUILD := build/model
MODEL_NAMES := line_protocol tag_pipeline tag_pipeline_refetch tag_pipeline_inval tag_pipeline_wait \
  tag_pipeline_held
MODEL_BINS := $(addprefix $(MODEL_BUILD)/,$(MODEL_NAMES))

.PHONY: model
model: $(MODEL_BINS)
	@for m in $(MODEL_BINS); do echo "== $$m"; $$m || exit 1; done

$(MODEL_BUILD)/%.c: model/%.m
	@mkdir -p $(MODEL_BUILD)
	rumur $< --output $@

# Each variant of the tag pipeline is made by sed from the one source, and the grep
# fails the build when a constant it changes has been renamed.

# The first run leaves out the liveness check, which would take it past five minutes at
# 5 sub-passes a run, and keeps Rumur's deadlock check
$(MODEL_BUILD)/tag_pipeline.c: model/tag_pipeline.m
	@mkdir -p $(MODEL_BUILD)
	sed -e '/^liveness/,$$d' $< > $(MODEL_BUILD)/tag_pipeline.m
	grep -q '^invariant "PENDING line has an owner"' $(MODEL_BUILD)/tag_pipeline.m
	! grep -q '^liveness' $(MODEL_BUILD)/tag_pipeline.m
	rumur $(MODEL_BUILD)/tag_pipeline.m --output $@

# Two injected errors per run, at 3 sub-passes a run so that it stays within five minutes
$(MODEL_BUILD)/tag_pipeline_refetch.c: model/tag_pipeline.m
	@mkdir -p $(MODEL_BUILD)
	sed -e 's/^  NSUB: 5;/  NSUB: 3;/' -e 's/^  ERRS: 1;/  ERRS: 2;/' $< > $(MODEL_BUILD)/tag_pipeline_refetch.m
	grep -q '^  NSUB: 3;' $(MODEL_BUILD)/tag_pipeline_refetch.m
	grep -q '^  ERRS: 2;' $(MODEL_BUILD)/tag_pipeline_refetch.m
	rumur $(MODEL_BUILD)/tag_pipeline_refetch.m --output $@

# One texel cache invalidate per run, at 4 sub-passes a run
$(MODEL_BUILD)/tag_pipeline_inval.c: model/tag_pipeline.m
	@mkdir -p $(MODEL_BUILD)
	sed -e 's/^  NSUB: 5;/  NSUB: 4;/' -e 's/^  INVALS: 0;/  INVALS: 1;/' $< > $(MODEL_BUILD)/tag_pipeline_inval.m
	grep -q '^  NSUB: 4;' $(MODEL_BUILD)/tag_pipeline_inval.m
	grep -q '^  INVALS: 1;' $(MODEL_BUILD)/tag_pipeline_inval.m
	rumur $(MODEL_BUILD)/tag_pipeline_inval.m --output $@

# And with the invalidate and one sub-pass a run that allocates and then waits for its
# other line, at 3 sub-passes a run
$(MODEL_BUILD)/tag_pipeline_wait.c: model/tag_pipeline.m
	@mkdir -p $(MODEL_BUILD)
	sed -e 's/^  NSUB: 5;/  NSUB: 3;/' -e 's/^  INVALS: 0;/  INVALS: 1;/' -e 's/^  WAITS: 0;/  WAITS: 1;/' \
	  $< > $(MODEL_BUILD)/tag_pipeline_wait.m
	grep -q '^  NSUB: 3;' $(MODEL_BUILD)/tag_pipeline_wait.m
	grep -q '^  INVALS: 1;' $(MODEL_BUILD)/tag_pipeline_wait.m
	grep -q '^  WAITS: 1;' $(MODEL_BUILD)/tag_pipeline_wait.m
	rumur $(MODEL_BUILD)/tag_pipeline_wait.m --output $@

# Three injected errors per run for the refetch's held close, at 2 sub-passes a run because
# 3 sub-passes with the liveness check take it well past five minutes
$(MODEL_BUILD)/tag_pipeline_held.c: model/tag_pipeline.m
	@mkdir -p $(MODEL_BUILD)
	sed -e 's/^  NSUB: 5;/  NSUB: 2;/' -e 's/^  ERRS: 1;/  ERRS: 3;/' $< > $(MODEL_BUILD)/tag_pipeline_held.m
	grep -q '^  NSUB: 2;' $(MODEL_BUILD)/tag_pipeline_held.m
	grep -q '^  ERRS: 3;' $(MODEL_BUILD)/tag_pipeline_held.m
	rumur $(MODEL_BUILD)/tag_pipeline_held.m --output $@

$(MODEL_BINS): $(MODEL_BUILD)/%: $(MODEL_BUILD)/%.c
	cc -O2 -mcx16 -o $@ $< -lpthread
