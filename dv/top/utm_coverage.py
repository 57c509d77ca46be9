# ============================================================================
# utm_coverage.py
# Functional cover points of the top-level bench
# ============================================================================

from cocotb_coverage.coverage import CoverCross, CoverPoint, coverage_db

from utm_model import formats as fmt

OPCODES = [fmt.START, fmt.STOP, fmt.RESTART, 0]
STATUSES = sorted(fmt.STATUS_NAMES)

# statuses each opcode can legally end in
LEGAL = {
    fmt.START: {fmt.OK, fmt.BAD_OWNER, fmt.HORIZON, fmt.QUOTA, fmt.FULL},
    fmt.STOP: {fmt.OK, fmt.BAD_OWNER, fmt.BAD_HANDLE, fmt.STALE, fmt.NOT_OWNER},
    fmt.RESTART: {fmt.OK, fmt.BAD_OWNER, fmt.BAD_HANDLE, fmt.HORIZON, fmt.STALE, fmt.NOT_OWNER},
    0: {fmt.BAD_OPCODE},
}


def _illegal(pair):
    opcode, status = pair
    return status not in LEGAL[opcode]


@CoverPoint("top.rsp.opcode", xf=lambda op, st, port: op if op in LEGAL else 0, bins=OPCODES)
@CoverPoint("top.rsp.status", xf=lambda op, st, port: st, bins=STATUSES)
@CoverPoint("top.rsp.port", xf=lambda op, st, port: port, bins=list(range(8)))
@CoverCross("top.rsp.opcode_x_status", items=["top.rsp.opcode", "top.rsp.status"],
            ign_bins=[(op, st) for op in OPCODES for st in STATUSES if _illegal((op, st))])
def sample_response(opcode, status, port):
    pass


def _late_bin(late):
    if late < 64:
        return "under 64"
    if late < 512:
        return "under 512"
    if late < 4096:
        return "under 4096"
    return "4096 or more"


@CoverPoint("top.event.owner_low", xf=lambda owner, late: min(owner, 8), bins=list(range(9)))
@CoverPoint("top.event.lateness", xf=lambda owner, late: _late_bin(late),
            bins=["under 64", "under 512", "under 4096", "4096 or more"])
def sample_event(owner, late):
    pass


def report(log, path=None):
    for name in sorted(coverage_db):
        item = coverage_db[name]
        log.info("coverage %-28s %4d of %4d (%5.1f%%)", name, item.coverage, item.size,
                 item.cover_percentage)
    if path:
        coverage_db.export_to_xml(filename=path)
