BUILD ?= $(abspath ../../../build/murphi)
export RUMUR ?= rumur
export CC ?= gcc
export THREADS ?= 2
export TIME_LIMIT ?= 300

# each run checks a copy of a model with the listed constants rewritten, and
# writes its result line to BUILD/NAME.result
RUN := ./run_model.sh $(BUILD)

.PHONY: all models controls clean

all: models controls
	@echo
	@cat $(BUILD)/*.result
	@! grep -q FAILED $(BUILD)/*.result

models:
	@mkdir -p $(BUILD)
	@rm -f $(BUILD)/*.result
	$(RUN) msg hbf_out_msg "" ""
	$(RUN) pipe hbf_out_pipe "" ""
	$(RUN) pipe_rtl hbf_out_pipe RTL_GUARD=true,GATHER_UNTIL_RESPONSE=false ""
	$(RUN) pipe_rtl_3 hbf_out_pipe RTL_GUARD=true,GATHER_UNTIL_RESPONSE=false,ANGLES=3,LINES=1 ""

# negative controls: each changed constant must make the named check fail,
# while the models themselves must pass and reach every cover property
controls: models
	$(RUN) msg_guard_from_data hbf_out_msg GUARD_FROM_READ=false \
		"two operations in flight on one block"
	$(RUN) msg_lost_angle hbf_out_msg GUARD_FROM_READ=false,OWNERSHIP_CHECKS=false,READS=3 \
		"misses an angle"
	$(RUN) msg_ring_spare hbf_out_msg RING_SPARE=0 "reservations within the ring"
	$(RUN) msg_early_descriptor hbf_out_msg DESCRIPTOR_WAITS=false "header of another frame"
	$(RUN) pipe_no_guard hbf_out_pipe GUARD=false "two operations in flight on one block"
	$(RUN) pipe_early_descriptor hbf_out_pipe DESCRIPTOR_WAITS=false "misses an angle"
	$(RUN) pipe_oldest_match hbf_out_pipe \
		RTL_GUARD=true,GATHER_UNTIL_RESPONSE=false,ANGLES=3,LINES=1,OLDEST_MATCH=true \
		"two operations in flight on one block"

clean:
	rm -rf $(BUILD)
