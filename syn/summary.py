import sys


class ReportError(Exception):
    pass


def read_lines(path):
    if not path.is_file():
        raise ReportError(f"{path.name} is missing")
    return path.read_text().splitlines()


def summarize(row, run, done, failure, parse):
    """Fill row from the reports of a finished run, or give the reason it failed or is unparsed.

    A run is finished when it holds the file done. failure(run) gives the reason when it
    does not, and parse(run, row) reads the reports into row and sets its status."""
    if not (run / done).is_file():
        row.update(status="FAILED", note=failure(run))
        return row
    try:
        parse(run, row)
    except ReportError as error:
        row.update(status="UNPARSED", note=str(error))
    return row


def broken(row):
    return row["status"] in ("FAILED", "UNPARSED")


def broken_line(name, row):
    return f"{name} {row['status']:<8} {row['note']}"


def write(lines, output, bad, total, noun, what):
    """Write the table to output and stdout, and return the exit code of the summary."""
    text = "\n".join(lines) + "\n"
    output.write_text(text)
    sys.stdout.write(text)
    if bad:
        sys.stderr.write(f"{what}: {bad} of {total} {noun} failed or left reports unparsed\n")
        return 1
    return 0
