# Runs each line of JOB_LIST as one job, JOB_COMMAND followed by the line's words, and starts the
# jobs in the order of the list. JOB_ORDER may name a file of prerequisites between jobs
# (job7: job2). Run without -j under a parent make, so that the jobs take the parent's job slots.
count := $(shell grep -c . $(JOB_LIST))
jobs := $(addprefix job,$(shell seq 1 $(count)))

all: $(jobs)

$(jobs): job%:
	+@sed -n '$*p' $(JOB_LIST) | xargs $(JOB_COMMAND)

ifdef JOB_ORDER
include $(JOB_ORDER)
endif

.PHONY: all $(jobs)
