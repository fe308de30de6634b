# Build of the top-level testbench from Verilator's output, run inside its
# object folder.

# GROUPED FILES
# Verilator writes a file for each class of the testbench, most of them a few
# hundred bytes, and every compile loads the 130 MB precompiled header first,
# which takes about 1.5 s of CPU time whatever the size of the file (a file of
# 158 bytes took as long). The files are compiled in groups of about
# GROUP_BYTES instead, the fast ones and the slow ones apart, as Verilator's
# own concatenated builds do. The class lists are read before Vtb.mk and set
# with override, so that Vtb.mk adds nothing to them.
GROUP_BYTES := 32000000
class_list = $(shell sed -n '/^$(1) +=/,/^$$/{/^VM_/d;s/\\//;p}' Vtb_classes.mk)

# $(call grouped,CLASSES): GROUP:CLASS for each class, filled in list order
grouped = $(shell for name in $(1); do echo "$$(stat -c %s $$name.cpp) $$name"; done | \
  awk -v limit=$(GROUP_BYTES) '{ if (used > 0 && used + $$1 > limit) { group++; used = 0 } \
    used += $$1; print group + 0 ":" $$2 }')
group_numbers = $(sort $(foreach item,$(1),$(firstword $(subst :, ,$(item)))))
group_members = $(foreach item,$(filter $(2):%,$(1)),$(word 2,$(subst :, ,$(item))))

# The testbench's own processes (its initial blocks, forks and test tasks, all
# coroutines of the tb class) fill large and rarely run files, so they are
# compiled with the slow files, without optimization and with their
# precompiled header. At -O1 they took longer than the rest of the build. The
# design is inlined into the same class, and its evaluation code in the other
# files of the class stays at -O1, because the tests spend their time there.
# The files are told apart by their content, since Verilator numbers them anew
# on every change.
TB_PROCESS := $(basename $(shell grep -l '^VlCoroutine Vtb_tb' \
  $(filter-out %__Slow.cpp,$(wildcard Vtb_tb__*.cpp)) /dev/null))
GROUPED_FAST := $(call grouped,$(filter-out $(TB_PROCESS),$(call class_list,VM_CLASSES_FAST)))
GROUPED_SLOW := $(call grouped,$(TB_PROCESS) $(call class_list,VM_CLASSES_SLOW))
override VM_CLASSES_FAST := $(addprefix Vtb__group_fast_,$(call group_numbers,$(GROUPED_FAST)))
override VM_CLASSES_SLOW := $(addprefix Vtb__group_slow_,$(call group_numbers,$(GROUPED_SLOW)))

include Vtb.mk

# A group file is written again only when its list changes, so that an
# unchanged build compiles nothing.
define group_file
Vtb__group_$(1).cpp: group-lists
	@$$(VERILATOR_INCLUDER) -DVL_INCLUDE_OPT=include $(addsuffix .cpp,$(2)) > $$@.new
	@cmp -s $$@.new $$@ && rm $$@.new || mv $$@.new $$@
endef
$(foreach number,$(call group_numbers,$(GROUPED_FAST)), \
  $(eval $(call group_file,fast_$(number),$(call group_members,$(GROUPED_FAST),$(number)))))
$(foreach number,$(call group_numbers,$(GROUPED_SLOW)), \
  $(eval $(call group_file,slow_$(number),$(call group_members,$(GROUPED_SLOW),$(number)))))
.PHONY: group-lists
group-lists: ;
