MODEL_BUILD := build/model
MODEL_SOURCES := $(filter-out dv/model/ks_gen_code.c,$(wildcard dv/model/*.c))
MODEL_HEADERS := $(wildcard dv/model/*.h)
MODEL_CFLAGS := -O2 -std=c11 -Wall -Wextra -fPIC -Idv/model

FER_FRAMES ?= 1200
FER_CROSSING_FRAMES ?= 3000
TRACK_FRAMES ?= 5000
FER_JOBS ?= $(shell nproc)

.PHONY: fer fer-quick fer-floor fer-track default-code

$(MODEL_BUILD)/libksfer.so: $(MODEL_SOURCES) $(MODEL_HEADERS) dv/fer/ks_fer.c
	@mkdir -p $(MODEL_BUILD)
	$(CC) $(MODEL_CFLAGS) -shared -o $@ $(MODEL_SOURCES) dv/fer/ks_fer.c -lm

$(MODEL_BUILD)/ks_gen_code: $(MODEL_SOURCES) $(MODEL_HEADERS) dv/model/ks_gen_code.c
	@mkdir -p $(MODEL_BUILD)
	$(CC) $(MODEL_CFLAGS) -o $@ $(MODEL_SOURCES) dv/model/ks_gen_code.c -lm

# regenerates the committed default code image
default-code: $(MODEL_BUILD)/ks_gen_code
	$(MODEL_BUILD)/ks_gen_code tests/cases/default_code.img

# frame-error targets and the tracking figure, outside CI (about 10 minutes with FER_JOBS=3, and
# the tracking figure about 3 minutes more with FER_JOBS=2)
fer: $(MODEL_BUILD)/libksfer.so
	@status=0; \
	$(PYTHON) dv/fer/fer.py --lib $< --frames $(FER_FRAMES) --crossing-frames $(FER_CROSSING_FRAMES) \
	  --jobs $(FER_JOBS) --out $(MODEL_BUILD)/fer || status=1; \
	$(PYTHON) dv/fer/track.py --lib $< --frames $(TRACK_FRAMES) --jobs $(FER_JOBS) --out $(MODEL_BUILD)/track \
	  || status=1; \
	exit $$status

# tracking figure alone
fer-track: $(MODEL_BUILD)/libksfer.so
	$(PYTHON) dv/fer/track.py --lib $< --frames $(TRACK_FRAMES) --jobs $(FER_JOBS) --out $(MODEL_BUILD)/track

# 300 frames a point, often too few for a crossing between two points with frame errors, so it can fail
fer-quick: $(MODEL_BUILD)/libksfer.so
	$(PYTHON) dv/fer/fer.py --lib $< --frames 300 --crossing-frames 300 --misdirected-frames 300 --jobs $(FER_JOBS) \
	  --out $(MODEL_BUILD)/fer-quick

# two-replica floor study, outside CI
FLOOR_POINTS ?= 1.5,1.6,1.7
FLOOR_FRAMES ?= 2500
FLOOR_SWEEP ?=

fer-floor: $(MODEL_BUILD)/libksfer.so
	$(PYTHON) dv/fer/floor.py --lib $< --points $(FLOOR_POINTS) --frames $(FLOOR_FRAMES) \
	  --sweep "$(FLOOR_SWEEP)" --jobs $(FER_JOBS) --out $(MODEL_BUILD)/floor
