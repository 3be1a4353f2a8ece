# SETTINGS
VERILATOR_COVERAGE ?= verilator_coverage
COVERAGE_DIR := $(BUILD)/coverage
COVERAGE_LINE_GOAL ?= 90
COVERAGE_BRANCH_GOAL ?= 90
COVERAGE_EXCLUSIONS := dv/coverage_exclusions.txt
COVERAGE_COVER_LIST := rtl/checkers/cover_checkers.f
# Cover checkers that are bound and counted in every harness, but whose points no top-level
# run reaches yet, so the report does not require them. The stride detector's points move to
# the cover list once a top-level run with prefetching enabled hits them.
COVERAGE_PENDING_LIST := rtl/checkers/pending_cover_checkers.f

# Unit tests built as compiled models with the harnesses' coverage options and
# added to the report. The small build keeps a full host vector in every
# directory entry, so pointer and broadcast entries come from slice/wide. The
# top-level runs keep far fewer than 4,096 lines in flight, so a regulator's
# count at its debt floor comes from the regulator's own test. Every unit model
# costs one more model build, so the list is kept short.
COVERAGE_UNITS ?= slice/wide regulator

# RUNS
# The data comes from the top-level runs of make test on the builds whose
# harnesses keep coverage counts, each run writing its own file beside its result.
COVERAGE_TOP_RUNS = $(filter $(addsuffix /%,$(TB_COVERAGE_BUILDS)),$(TB_ALL_RUNS))
COVERAGE_MODEL_OUT := $(COVERAGE_DIR)/unit-model

.PHONY: coverage coverage-runs coverage-units coverage-report
coverage: $(if $(strip $(COVERAGE_UNITS)),coverage-units)
	@$(MAKE) --no-print-directory coverage-report

# Runs only the top-level tests that the report reads, without make test.
coverage-runs:
	@test -n "$(COVERAGE_TOP_RUNS)" || { echo "FAIL coverage: no top-level run on $(TB_COVERAGE_BUILDS)"; exit 1; }
	@$(MAKE) --no-print-directory -k -j$(JOBS) TOP_TESTS='$(COVERAGE_TOP_RUNS)' tb-results || true

coverage-units:
	@mkdir -p $(COVERAGE_DIR)
	@rm -f $(COVERAGE_UNITS:%=$(COVERAGE_MODEL_OUT)/%/coverage.dat)
	@$(MAKE) --no-print-directory -k $(if $(findstring jobserver,$(MAKEFLAGS)),,-j$(JOBS)) BUILD=$(COVERAGE_DIR) \
	  'SIM_FLAGS=$(SIM_FLAGS) $(TB_COVERAGE)' \
	  'SIM_ARGS=$(SIM_ARGS) +verilator+coverage+file+$$(@D)/coverage.dat' \
	  $(COVERAGE_UNITS:%=$(COVERAGE_MODEL_OUT)/%/result) > $(COVERAGE_DIR)/units.log 2>&1 || true

# MERGE AND REPORT
# Only passing runs count. A run that failed is listed and leaves its data out,
# and a passing run without data fails the report.
coverage-report:
	@mkdir -p $(COVERAGE_DIR)
	@rm -f $(COVERAGE_DIR)/merged.dat $(COVERAGE_DIR)/report.txt $(COVERAGE_DIR)/inputs.new
	@test -n "$(COVERAGE_TOP_RUNS)" || { echo "FAIL coverage: no top-level run on $(TB_COVERAGE_BUILDS)"; exit 1; }
	@for run in $(COVERAGE_TOP_RUNS); do \
	  result=$(TB_OUT)/$$(dirname $$run)/run/$$(basename $$run); \
	  cat $$result.result 2> /dev/null || echo "FAIL $$run missing, run make test first"; \
	  if grep -qx "PASS $$run" $$result.result 2> /dev/null; then \
	    if [ -s $$result.dat ]; then echo $$result.dat >> $(COVERAGE_DIR)/inputs.new; \
	    else echo "FAIL $$run passed without coverage data"; fi; \
	  fi; \
	done > $(COVERAGE_DIR)/runs.txt
	@for unit in $(COVERAGE_UNITS); do \
	  cat $(COVERAGE_MODEL_OUT)/$$unit/result 2> /dev/null || echo "FAIL $$unit missing"; \
	  if grep -q '^PASS' $(COVERAGE_MODEL_OUT)/$$unit/result 2> /dev/null; then \
	    echo $(COVERAGE_MODEL_OUT)/$$unit/coverage.dat >> $(COVERAGE_DIR)/inputs.new; \
	  fi; \
	done >> $(COVERAGE_DIR)/runs.txt
	@touch $(COVERAGE_DIR)/inputs.new && mv $(COVERAGE_DIR)/inputs.new $(COVERAGE_DIR)/inputs.txt
	@grep -v '^PASS' $(COVERAGE_DIR)/runs.txt || true
	@! grep -q 'without coverage data' $(COVERAGE_DIR)/runs.txt || { echo "FAIL coverage: data missing"; exit 1; }
	@test -s $(COVERAGE_DIR)/inputs.txt || { echo "FAIL coverage: no passing run wrote data"; exit 1; }
	@echo "$$(wc -l < $(COVERAGE_DIR)/inputs.txt) data files from passing runs"
	@$(VERILATOR_COVERAGE) --write $(COVERAGE_DIR)/merged.dat $$(cat $(COVERAGE_DIR)/inputs.txt) \
	  > $(COVERAGE_DIR)/merge.log 2>&1 || { cat $(COVERAGE_DIR)/merge.log; echo "FAIL coverage: merge"; exit 1; }
	@rm -rf $(COVERAGE_DIR)/annotated
	@$(VERILATOR_COVERAGE) --annotate $(COVERAGE_DIR)/annotated --annotate-points $(COVERAGE_DIR)/merged.dat \
	  >> $(COVERAGE_DIR)/merge.log 2>&1 || { cat $(COVERAGE_DIR)/merge.log; echo "FAIL coverage: annotation"; exit 1; }
	@python3 -c "$$coverage_report" $(COVERAGE_DIR)/merged.dat $(COVERAGE_EXCLUSIONS) \
	  $(COVERAGE_LINE_GOAL) $(COVERAGE_BRANCH_GOAL) $(COVERAGE_COVER_LIST) | tee $(COVERAGE_DIR)/report.txt

# Line and branch figures of rtl/ without the checkers. A point is counted once
# over every instance and run that holds it. A line counts as covered when any
# point that spans it was reached, and every arm of an if or case is a branch.
# Every labelled cover property of the files in the cover list must be hit or be
# waived with a reason in the exclusions file, as file:label.
define coverage_report
import collections, re, sys

data_file, exclusion_file, line_goal, branch_goal, cover_list = sys.argv[1], sys.argv[2], float(sys.argv[3]), float(sys.argv[4]), sys.argv[5]
BRANCH_KINDS = {"if", "else", "elsif", "case", "cond_then", "cond_else"}

def spans(text):
    lines = set()
    for part in filter(None, text.split(",")):
        low, _, high = part.partition("-")
        lines.update(range(int(low), int(high or low) + 1))
    return lines

exclusions = []
waivers = {}
for number, raw in enumerate(open(exclusion_file), 1):
    entry = raw.split("#", 1)[0].strip()
    if not entry:
        continue
    match = re.match(r"(\S+?):([A-Za-z_]\w*)\s+(\S.*)$$", entry)
    if match:
        waivers[(match.group(1), match.group(2))] = [match.group(3), False]
        continue
    match = re.match(r"(\S+?)(?::(\d+)(?:-(\d+))?)?\s+(\S.*)$$", entry)
    if not match:
        sys.exit("FAIL coverage: %s line %d needs a file, optional lines or a cover label, and a reason" % (exclusion_file, number))
    path, low, high = match.group(1), match.group(2), match.group(3)
    low = int(low) if low else None
    exclusions.append([path, low, int(high) if high else low, 0])

def excluded(path, line):
    for exclusion in exclusions:
        if exclusion[0] == path and (exclusion[1] is None or exclusion[1] <= line <= exclusion[2]):
            exclusion[3] += 1
            return True
    return False

# Cover points named in the checker sources of the cover list
expected = []
for raw in open(cover_list):
    path = raw.split("//", 1)[0].strip()
    if path:
        labels = re.findall(r"^\s*(\w+)\s*:\s*\n\s*cover\s+property", open(path).read(), re.M)
        if not labels:
            sys.exit("FAIL coverage: no labelled cover property in " + path)
        expected += [(path, label) for label in labels]

points = {}
covers = collections.Counter()
parsed = 0
for raw in open(data_file, encoding="utf-8", errors="replace"):
    match = re.match(r"C '(.*)' (\d+)\s*$$", raw)
    if not match:
        continue
    parsed += 1
    fields = dict(item.split("\x02", 1) for item in match.group(1).split("\x01") if "\x02" in item)
    path = fields.get("f", "")
    if fields.get("t") == "user":
        covers[(path, fields.get("o", ""))] += int(match.group(2))
        continue
    if not path.startswith("rtl/") or path.startswith("rtl/checkers/"):
        continue
    if fields.get("t") not in ("line", "branch"):
        continue
    key = (path, int(fields["l"]), fields.get("n", ""), fields.get("o", ""))
    entry = points.setdefault(key, [0, spans(fields.get("S", ""))])
    entry[0] += int(match.group(2))
if parsed == 0:
    sys.exit("FAIL coverage: no coverage point read from " + data_file)

line_hit = collections.defaultdict(dict)
branch = collections.defaultdict(lambda: [0, 0])
for (path, line, column, kind), (count, lines) in points.items():
    for number in lines:
        if not excluded(path, number):
            line_hit[path][number] = line_hit[path].get(number, False) or count > 0
    if kind in BRANCH_KINDS and not excluded(path, line):
        branch[path][0] += count > 0
        branch[path][1] += 1

unused = [exclusion[0] + ("" if exclusion[1] is None else ":%d" % exclusion[1]) for exclusion in exclusions if not exclusion[3]]
unused += ["%s:%s" % key for key in waivers if key not in expected]
if unused:
    sys.exit("FAIL coverage: exclusions that match no point: " + ", ".join(unused))

rows = []
for path in sorted(set(line_hit) | set(branch)):
    lines = line_hit.get(path, {})
    rows.append((path, sum(lines.values()), len(lines), branch[path][0], branch[path][1]))
if not rows:
    sys.exit("FAIL coverage: no point in rtl/ outside rtl/checkers")

def percent(hit, total):
    return 100.0 * hit / total if total else 100.0

line_total = [sum(row[1] for row in rows), sum(row[2] for row in rows)]
branch_total = [sum(row[3] for row in rows), sum(row[4] for row in rows)]
print("Least covered files (lines, branches)")
rows.sort(key=lambda row: (min(percent(row[1], row[2]), percent(row[3], row[4])), row[0]))
for path, lines_hit, lines, branches_hit, branches in rows[:10]:
    print("  %-48s %6.1f%% of %5d  %6.1f%% of %5d" % (path, percent(lines_hit, lines), lines,
                                                  percent(branches_hit, branches), branches))

# COVER POINTS
failed = False
hit = 0
print("Cover points (hits over every instance and run)")
for path, label in expected:
    name = "%s:%s" % (path.rsplit("/", 1)[-1].rsplit(".", 1)[0], label)
    if (path, label) not in covers:
        print("  FAIL   %-52s not in the data" % name)
        failed = True
    elif covers[(path, label)]:
        print("  %-6d %s" % (covers[(path, label)], name))
        hit += 1
    elif (path, label) in waivers:
        print("  waived %-52s %s" % (name, waivers[(path, label)][0]))
    else:
        print("  MISSED %s" % name)
        failed = True
others = [count for (path, label), count in covers.items() if path not in {entry[0] for entry in expected}]
print("%d of %d cover points hit, %d waived; other cover properties: %d of %d hit" % (
    hit, len(expected), sum(1 for key in expected if key in waivers and not covers.get(key)),
    sum(1 for count in others if count), len(others)))

line_percent = percent(*line_total)
branch_percent = percent(*branch_total)
print("%d files, %d exclusions" % (len(rows), len(exclusions)))
for name, value, total, goal in (("lines", line_percent, line_total, line_goal),
                                 ("branches", branch_percent, branch_total, branch_goal)):
    ok = value >= goal
    failed = failed or not ok
    print("%-4s  %s %.1f%% (%d of %d), goal %.0f%%" % ("ok" if ok else "FAIL", name, value, total[0], total[1], goal))
if any(key in waivers and covers.get(key) for key in expected):
    print("note  waived cover points that were hit: " + ", ".join("%s:%s" % key for key in expected if key in waivers and covers.get(key)))
sys.exit(1 if failed else 0)
endef
export coverage_report
