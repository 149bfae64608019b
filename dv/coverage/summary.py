import re
from dataclasses import dataclass, field
from pathlib import Path

# Only the design's own sources count, not the checkers or the testbench.
RTL_FILE = re.compile(r"^rtl/[^/]+\.sv$")

COVER_MODULE = "rn_cover_points"
COVER_POINTS = (
    "c_dispatch_meets_broadcast",
    "c_miss_with_selected_grandchild",
    "c_mispredict_meets_cancel",
    "c_divide_into_reserved_slot",
    "c_single_error_on_replayed_load",
    "c_corrected_alu",
    "c_corrected_branch",
    "c_corrected_multiply",
    "c_corrected_divide",
    "c_corrected_load_agu0",
    "c_corrected_load_agu1",
    "c_corrected_store_address_agu0",
    "c_corrected_store_address_agu1",
    "c_corrected_store_data",
    "c_single_error_every_read_port",
    "c_killed_grant_alu",
    "c_killed_grant_branch",
    "c_killed_grant_multiply",
    "c_killed_grant_divide",
    "c_killed_grant_load",
    "c_killed_grant_store_address",
    "c_killed_grant_store_data",
    "c_killed_grant_corrected",
    "c_smt_grant_switch_alu",
    "c_smt_grant_switch_mdu",
    "c_smt_grant_switch_agu",
    "c_smt_grant_switch_std",
    "c_smt_held_by_reserve",
    "c_smt_group_parked",
    "c_smt_held_by_claim",
    "c_smt_flush_alu_sc",
    "c_smt_flush_alu_rr",
    "c_smt_flush_alu_ex",
    "c_smt_flush_alu_r1",
    "c_smt_flush_mdu_sc",
    "c_smt_flush_mdu_rr",
    "c_smt_flush_mdu_ex",
    "c_smt_flush_mdu_r1",
    "c_smt_flush_agu_sc",
    "c_smt_flush_agu_rr",
    "c_smt_flush_agu_ex",
    "c_smt_flush_agu_r1",
    "c_smt_flush_std_sc",
    "c_smt_flush_std_rr",
    "c_smt_flush_std_ex",
    "c_smt_flush_std_r1",
    "c_smt_flush_divider",
    "c_smt_flush_rc",
    "c_smt_flush_beside_kill",
    "c_smt_flush_beside_clear",
    "c_smt_flush_beside_cancel",
    "c_smt_flush_beside_confirm",
    "c_smt_flush_beside_fill",
    "c_smt_flush_beside_corrected",
    "c_smt_flush_beside_divide",
    "c_smt_flush_beside_error",
    "c_removed_check_epoch_ex",
    "c_removed_check_epoch_rr",
    "c_removed_check_epoch_two_regs",
    "c_removed_check_epoch_three_regs",
    "c_removed_check_miss_ex",
    "c_removed_check_miss_rr",
    "c_removed_check_fill_in_cancel",
    "c_removed_dependent_of_erring_op",
    "c_reselected_after_miss_cancel",
    "c_reader_after_epoch_revert",
    "c_corrected_cancelled_in_rr",
    "c_corrected_cancelled_in_rc",
    "c_corrected_launch_in_miss",
    "c_corrected_launch_slot_reused",
    "c_corrected_other_source_r1",
    "c_corrected_other_source_r2",
    "c_smt_grant_switch_fp",
    "c_fp_three_buses_one_cycle",
    "c_fp_three_buses_in_ds2",
    "c_fp_grant_cancelled_by_miss",
    "c_fp_corrected_op",
    "c_fp_corrected_three_sources",
    "c_fp_single_error_fp_file",
    "c_fp_single_error_int_source",
    "c_fp_double_error",
    "c_fp_parity_error",
    "c_fp_killed_grant",
    "c_fp_divide_past_reserved_slot",
    "c_fp_flush_full_port",
    "c_fp_flush_divider",
    "c_fp_chain_addend",
    "c_fp_chain_multiplicand",
    "c_fp_port_full",
    "c_fp_load_hit_use",
    "c_fp_woken_by_fill",
    "c_fp_addend_miss_reverted",
    "c_fp_single_error_source1",
    "c_fp_single_error_source2",
    "c_fp_single_error_source3",
    "c_fp_corrected_fma",
    "c_fp_scrub_fp_file",
    "c_fp_corrected_after_pipelined",
    "c_fp_short_after_other_fma",
)

# Verilator puts if and else outcomes and the arms of ?: in branch points. Case
# items and the arms of an if-else-if chain come as line points of their own,
# and they are decisions too, so they join the branches.
DECISION_LINE_POINTS = ("case", "if", "elsif", "else")

EXCLUSION_LINE = re.compile(r"^(\S+):(\d+)\s+(\S+)\s+(\S.*)$")


class DataError(Exception):
    pass


@dataclass
class Point:
    file: str
    line: int
    column: str
    kind: str  # line, branch or user
    comment: str
    lines: tuple
    count: int = 0


@dataclass
class FileFigures:
    lines_total: int = 0
    lines_hit: int = 0
    branches_total: int = 0
    branches_hit: int = 0
    missed_branches: list = field(default_factory=list)


@dataclass
class Result:
    files: dict
    lines_total: int
    lines_hit: int
    branches_total: int
    branches_hit: int
    covers: dict
    unmeasured: list
    excluded: int
    target: float
    errors: list
    listed: dict = field(default_factory=dict)


@dataclass
class Exclusion:
    file: str
    line: int
    comment: str
    reason: str
    matched: int = 0


# COVERAGE DATA
def parse_span(text, line):
    if not text:
        return (line,)
    lines = []
    for part in text.split(","):
        first, _, last = part.partition("-")
        if not first.isdigit() or (last and not last.isdigit()):
            raise DataError(f"cannot parse the line span '{text}'")
        lines.extend(range(int(first), int(last or first) + 1))
    return tuple(lines)


def read_points(path):
    points = {}
    text = Path(path).read_text(errors="replace").splitlines()
    if not text or not text[0].startswith("# SystemC::Coverage"):
        raise DataError(f"{path}: not a coverage data file")
    for number, row in enumerate(text[1:], start=2):
        if not row.strip():
            continue
        if not row.startswith("C '") or "' " not in row:
            raise DataError(f"{path}:{number}: cannot parse '{row[:80]}'")
        key, _, count = row[3:].rpartition("' ")
        if not count.strip().isdigit():
            raise DataError(f"{path}:{number}: count '{count}' is not a number")
        fields = {}
        for item in key.split("\x01"):
            if item:
                name, separator, value = item.partition("\x02")
                if not separator:
                    raise DataError(f"{path}:{number}: cannot parse the key")
                fields[name] = value
        for name in ("f", "l", "t"):
            if name not in fields:
                raise DataError(f"{path}:{number}: the key has no '{name}' field")
        line = int(fields["l"])
        comment = fields.get("o", "")
        identity = (fields["f"], line, fields.get("n", ""), fields["t"], comment)
        if identity not in points:
            points[identity] = Point(fields["f"], line, fields.get("n", ""), fields["t"], comment,
                                     parse_span(fields.get("S", ""), line))
        # Instances of one module and runs of one configuration add up.
        points[identity].count += int(count)
    return list(points.values())


# EXCLUSIONS
def read_exclusions(path):
    path = Path(path)
    if not path.is_file():
        raise DataError(f"{path}: file is missing")
    exclusions = []
    for number, row in enumerate(path.read_text().splitlines(), start=1):
        stripped = row.strip()
        if not stripped or stripped.startswith("#"):
            continue
        match = EXCLUSION_LINE.match(stripped)
        if not match:
            raise DataError(f"{path}:{number}: expected '<file>:<line> <point> <reason>'")
        exclusions.append(Exclusion(match[1], int(match[2]), match[3], match[4]))
    return exclusions


def excluded_by(point, exclusions):
    for exclusion in exclusions:
        if (exclusion.file, exclusion.line, exclusion.comment) == (point.file, point.line, point.comment):
            return exclusion
    return None


# FIGURES
def summarize(data_path, exclusions, target, root):
    points = read_points(data_path)
    errors = []
    files = {}
    line_counts = {}
    excluded = 0

    for point in points:
        if not RTL_FILE.match(point.file) or point.kind not in ("line", "branch"):
            continue
        figures = files.setdefault(point.file, FileFigures())
        exclusion = excluded_by(point, exclusions)
        if exclusion:
            exclusion.matched += 1
            excluded += 1
            if point.count:
                errors.append(f"excluded point was hit {point.count} times: {point.file}:"
                              f"{point.line} {point.comment} ({exclusion.reason})")
            continue

        for line in point.lines:
            key = (point.file, line)
            line_counts[key] = max(line_counts.get(key, 0), point.count)

        if point.kind == "branch" or point.comment in DECISION_LINE_POINTS:
            figures.branches_total += 1
            if point.count:
                figures.branches_hit += 1
            else:
                figures.missed_branches.append(f"{point.line} {point.comment}")

    for exclusion in exclusions:
        if not exclusion.matched:
            errors.append(f"exclusion matches no point: {exclusion.file}:{exclusion.line} "
                          f"{exclusion.comment}")

    # A line listed only by excluded points never enters the totals.
    for (name, line), count in line_counts.items():
        figures = files[name]
        figures.lines_total += 1
        if count:
            figures.lines_hit += 1

    covers = {name: None for name in COVER_POINTS}
    for point in points:
        if point.kind != "user":
            continue
        for name in COVER_POINTS:
            if point.comment == name and point.file.endswith(COVER_MODULE + ".sv"):
                covers[name] = (covers[name] or 0) + point.count
    for name, count in covers.items():
        if count is None:
            errors.append(f"cover point {name} is missing from the coverage data")

    if not files:
        errors.append("the coverage data holds no point of an RTL file")
    sources = sorted(str(path.relative_to(root)) for path in Path(root).glob("rtl/*.sv"))
    unmeasured = [name for name in sources if name not in files]

    result = Result(
        files=dict(sorted(files.items())),
        lines_total=sum(f.lines_total for f in files.values()),
        lines_hit=sum(f.lines_hit for f in files.values()),
        branches_total=sum(f.branches_total for f in files.values()),
        branches_hit=sum(f.branches_hit for f in files.values()),
        covers=covers,
        unmeasured=unmeasured,
        excluded=excluded,
        target=target,
        errors=errors,
        listed=read_known_not_hit(root, errors),
    )

    # A missed target or a cover point that no run hit fails the check.
    line_pct = percent(result.lines_hit, result.lines_total)
    branch_pct = percent(result.branches_hit, result.branches_total)
    if line_pct < target:
        errors.append(f"line coverage {line_pct:.1f}% is below the {target:g}% target")
    if branch_pct < target:
        errors.append(f"branch coverage {branch_pct:.1f}% is below the {target:g}% target")
    for name, count in covers.items():
        if count == 0 and name not in result.listed:
            errors.append(f"cover point {name} was not hit")
    return result


# Cover points that no test reaches yet, one a line with its reason. Such a
# point is reported but does not fail the check, like a listed test.
KNOWN_NOT_HIT = Path("dv/coverage/known_not_hit")


def read_known_not_hit(root, errors):
    path = Path(root) / KNOWN_NOT_HIT
    listed = {}
    if not path.is_file():
        return listed
    for text in path.read_text().splitlines():
        if not text.strip() or text.startswith("#"):
            continue
        name, _, reason = text.strip().partition(" ")
        if name not in COVER_POINTS:
            errors.append(f"{KNOWN_NOT_HIT}: {name} is not a cover point of the test plan")
        elif not reason.strip():
            errors.append(f"{KNOWN_NOT_HIT}: {name} has no reason")
        else:
            listed[name] = reason.strip()
    return listed


def percent(hit, total):
    return 100.0 * hit / total if total else 0.0


def row(name, lines_hit, lines_total, branches_hit, branches_total):
    def cell(hit, total):
        share = f"{percent(hit, total):6.1f}" if total else f"{'-':>6}"
        return f"{hit:>5}/{total:<5} {share}"
    return f"{name:<28} {cell(lines_hit, lines_total)}   {cell(branches_hit, branches_total)}"


MEASURE = (
    "Lines are the source lines that Verilator's line and branch points list: statements of",
    "procedural blocks and functions, case items, and the arms of if and ?:. A line counts as",
    "hit when any point that lists it was hit. Continuous assignments, declarations and",
    "instances hold no point, except the arms of a ?: in them. Branches are both outcomes of",
    "every if, both arms of every ?:, every case item and every arm of an if-else-if chain.",
    "Counts add up over instances, builds and passing runs. Toggles are not measured.",
)


def render(result, header):
    out = []
    out.extend(header)
    out.append("")
    out.extend(MEASURE)
    out.append("")
    out.append(f"{'file':<28} {'lines':>11} {'%':>6}   {'branches':>11} {'%':>6}")
    for name, figures in result.files.items():
        out.append(row(name, figures.lines_hit, figures.lines_total,
                       figures.branches_hit, figures.branches_total))
    out.append(row("total", result.lines_hit, result.lines_total,
                   result.branches_hit, result.branches_total))
    line_pct = percent(result.lines_hit, result.lines_total)
    branch_pct = percent(result.branches_hit, result.branches_total)
    if result.unmeasured:
        out.append("")
        out.append("Files with no coverage point, so not in the totals: "
                   + ", ".join(result.unmeasured))
    out.append("")
    out.append(f"Excluded points: {result.excluded}")
    out.append("")

    out.append("Cover points of the test plan:")
    for name, count in result.covers.items():
        if count is None:
            out.append(f"  {name:<36} missing from the data")
        else:
            state = "hit" if count else "NOT HIT"
            if name in result.listed:
                state += ", listed" if not count else ", listed but now hit"
            out.append(f"  {name:<36} {state:<8} {count} cycles")
    out.append("")

    for error in result.errors:
        out.append(f"error: {error}")
    if result.errors:
        out.append("")

    out.append("Branches not taken, by file and line:")
    for name, figures in result.files.items():
        if figures.missed_branches:
            out.append(f"  {name}: " + ", ".join(figures.missed_branches))
    out.append("")
    out.append(f"RN_FIGURE coverage_line_pct {line_pct:.1f} %")
    out.append(f"RN_FIGURE coverage_branch_pct {branch_pct:.1f} %")
    return "\n".join(out) + "\n"
