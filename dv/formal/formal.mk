# Formal proofs

FORMAL_DIR := dv/formal
FORMAL_BUILD ?= $(or $(BUILD),build)/formal
SBY ?= sby
# The longest proofs have run past 15 minutes under the load of make ci, so
# each proof gets 30 minutes before it counts as failed
FORMAL_TIMEOUT ?= 1800

# Proofs as name,script,task ("-" for a script without tasks). Each script
# names its mode and engine. A prove task passes only on a proof; a bmc task
# passes only when it reaches its stated depth with no failure. The longest
# proofs come first, so that make ci does not end waiting on one of them.
# The recovery engine's proof runs as three tasks, its round-robin turns, its
# reserved turns and the completion register, because PDR closes each group
# alone in a third of the time it needs for all of them together.
FORMAL_PROOFS := \
  cbm,cbm,- \
  rrs_eng_turns,rrs_eng,turns \
  rrs_eng_reserved,rrs_eng,reserved \
  rrs_req,rrs_req,- \
  reg_cq,reg_cq,- \
  rrs_cpl,rrs_cpl,- \
  rlt,rlt,- \
  rrs_eng_cpl,rrs_eng,cpl \
  fifo_depth4,fifo,depth4 \
  fifo_depth3,fifo,depth3 \
  fifo_depth2,fifo,depth2 \
  fifo_depth1,fifo,depth1 \
  rst_sync,rst_sync,-

comma := ,
formal_field = $(word $(2),$(subst $(comma), ,$(1)))

FORMAL_TARGETS := $(foreach proof,$(FORMAL_PROOFS),formal-$(call formal_field,$(proof),1))

.PHONY: formal $(FORMAL_TARGETS)

formal:
	@$(RUN_TESTS) formal $(FORMAL_TARGETS)

define formal_rule
formal-$(call formal_field,$(1),1):
	@SBY="$(SBY)" $(FORMAL_DIR)/prove.sh $(call formal_field,$(1),1) $(call formal_field,$(1),2) \
	  $(call formal_field,$(1),3) $(FORMAL_BUILD) $(FORMAL_TIMEOUT)
endef

$(foreach proof,$(FORMAL_PROOFS),$(eval $(call formal_rule,$(proof))))
