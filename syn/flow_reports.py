PLATFORM = "asap7"
NUMBER = r"-?\d+(?:\.\d+)?"


class ReportError(Exception):
    pass


def require(path, kind):
    if not path.is_file():
        raise ReportError(f"missing {kind} {path}")


def read_report(path, result=None, script=None):
    """Text of a report, which must not be older than the result it was written from."""
    require(path, "report")
    text = path.read_text()
    if not text.strip():
        raise ReportError(f"empty report {path}")
    if result is not None and path.stat().st_mtime < result.stat().st_mtime:
        raise ReportError(f"{path} is older than {result}, rerun {script}")
    return text

