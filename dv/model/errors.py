# =============================================================================
# errors.py
# Frame status codes and the decode error
# =============================================================================

OK = 0
DESC = 1
HEADER = 2
WINDOW = 3
READ = 4
SYNTAX = 5
OVERRUN = 6
TERMINATE = 7
BINCAP = 8
BUDGET = 9
WRITE = 10
WATCHDOG = 11
RESTORE = 12

STATUS_NAMES = {
    OK: "OK",
    DESC: "DESC",
    HEADER: "HEADER",
    WINDOW: "WINDOW",
    READ: "READ",
    SYNTAX: "SYNTAX",
    OVERRUN: "OVERRUN",
    TERMINATE: "TERMINATE",
    BINCAP: "BINCAP",
    BUDGET: "BUDGET",
    WRITE: "WRITE",
    WATCHDOG: "WATCHDOG",
    RESTORE: "RESTORE",
}
STATUS_CODES = {name: code for code, name in STATUS_NAMES.items()}

# Error location partition field
LOCATION_SLICE = 5
LOCATION_FRAME = 6
LOCATION_NONE = 7


def status_code(status):
    """Return the numeric code of a status given by name or code."""
    if isinstance(status, str):
        return STATUS_CODES[status.upper()]
    code = int(status)
    if code not in STATUS_NAMES:
        raise ValueError(f"unknown status {status!r}")
    return code


def status_name(status):
    return STATUS_NAMES[status_code(status)]


class DecodeError(Exception):
    """A decode failure with one status of the frame status table.

    status is always the numeric code, name its name. detail is free text.
    """

    def __init__(self, status, detail=""):
        self.status = status_code(status)
        self.name = STATUS_NAMES[self.status]
        self.detail = detail
        super().__init__(f"{self.name}: {detail}" if detail else self.name)
