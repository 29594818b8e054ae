# protocol models, run outside CI
MODEL_OUT := $(BUILD)/model
MODEL_MSG := dv/murphi/alp_slice_msg.m
MODEL_PIPE := dv/murphi/alp_slice_pipe.m
MODEL_LINK := dv/murphi/alp_mesh_link.m
MODEL_RUN := dv/murphi/alp_mesh_run.m

.PHONY: model

model:
	dv/murphi/run_model.sh $(MODEL_MSG) $(MODEL_OUT)
	dv/murphi/run_model.sh $(MODEL_PIPE) $(MODEL_OUT)
	dv/murphi/run_model.sh $(MODEL_PIPE) $(MODEL_OUT)/queue3 "" QD=3
	dv/murphi/run_model.sh $(MODEL_PIPE) $(MODEL_OUT)/replay3 "" RQD=3
	dv/murphi/run_model.sh $(MODEL_MSG) $(MODEL_OUT) ORDER_RQ
	dv/murphi/run_model.sh $(MODEL_MSG) $(MODEL_OUT) WAIT_VB
	dv/murphi/run_model.sh $(MODEL_MSG) $(MODEL_OUT) FLUSH_AT_ACK
	dv/murphi/run_model.sh $(MODEL_PIPE) $(MODEL_OUT) FWD_DATA
	dv/murphi/run_model.sh $(MODEL_PIPE) $(MODEL_OUT) FIX_TAGS
	dv/murphi/run_model.sh $(MODEL_PIPE) $(MODEL_OUT) MSHR_FIRST
	dv/murphi/run_model.sh $(MODEL_PIPE) $(MODEL_OUT) RQ_FIRST
	dv/murphi/run_model.sh $(MODEL_PIPE) $(MODEL_OUT) DROP_STALE QD=3
	dv/murphi/run_model.sh $(MODEL_PIPE) $(MODEL_OUT) FWD_LATE
	dv/murphi/run_model.sh $(MODEL_PIPE) $(MODEL_OUT) LATE_FOLLOW
	dv/murphi/run_model.sh $(MODEL_PIPE) $(MODEL_OUT) RQ_PASS
	dv/murphi/run_model.sh $(MODEL_PIPE) $(MODEL_OUT) RQ_DROP_STALE
	dv/murphi/run_model.sh $(MODEL_PIPE) $(MODEL_OUT) RQ_KEEP_KICK
	dv/murphi/run_model.sh $(MODEL_PIPE) $(MODEL_OUT) RQ_COUNT
	dv/murphi/run_model.sh $(MODEL_PIPE) $(MODEL_OUT) RQ_KICK_EVENTS
	dv/murphi/run_model.sh $(MODEL_PIPE) $(MODEL_OUT) PASS_OVER
	dv/murphi/run_model.sh $(MODEL_PIPE) $(MODEL_OUT) PASS_MISS
	dv/murphi/run_model.sh $(MODEL_LINK) $(MODEL_OUT)
	dv/murphi/run_model.sh $(MODEL_LINK) $(MODEL_OUT) ERR_TAIL
	dv/murphi/run_model.sh $(MODEL_LINK) $(MODEL_OUT) HOLD_EMPTY
	dv/murphi/run_model.sh $(MODEL_LINK) $(MODEL_OUT) RESTART_FULL
	dv/murphi/run_model.sh $(MODEL_LINK) $(MODEL_OUT) SEND_WAIT
	dv/murphi/run_model.sh $(MODEL_LINK) $(MODEL_OUT) RECV_WAIT
	dv/murphi/run_model.sh $(MODEL_RUN) $(MODEL_OUT)
	dv/murphi/run_model.sh $(MODEL_RUN) $(MODEL_OUT)/run4 "" RUNS=4
	dv/murphi/run_model.sh $(MODEL_RUN) $(MODEL_OUT) WAIT_DRAIN THREAD_DROPS=1
	dv/murphi/run_model.sh $(MODEL_RUN) $(MODEL_OUT)/run4 WAIT_DRAIN THREAD_DROPS=1 RUNS=4
	dv/murphi/run_model.sh $(MODEL_RUN) $(MODEL_OUT) COUNT_ANSWERS_IN_RESET
	dv/murphi/run_model.sh $(MODEL_RUN) $(MODEL_OUT)/run4 COUNT_ANSWERS_IN_RESET RUNS=4
