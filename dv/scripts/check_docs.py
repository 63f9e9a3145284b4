#!/usr/bin/env python3

import io
import sys

try:
    import docutils.core
    import docutils.utils
except ImportError:
    sys.exit("check_docs: docutils is not installed, so the documents were not checked")

# Warnings are errors. Highlighting is off so that the check does not depend on
# whether pygments is installed.
SETTINGS = {
    "report_level": docutils.utils.Reporter.WARNING_LEVEL,
    "halt_level": docutils.utils.Reporter.WARNING_LEVEL,
    "syntax_highlight": "none",
    "input_encoding": "utf-8",
}


# A message quotes the whole block it fails on, which can be a long table.
def first_line(text):
    return text.strip().split("\n")[0]


def check(path):
    messages = io.StringIO()
    settings = dict(SETTINGS, warning_stream=messages)
    try:
        with open(path, encoding="utf-8") as source:
            text = source.read()
        document = docutils.core.publish_doctree(
            text, source_path=path, settings_overrides=settings
        )
    except (OSError, UnicodeDecodeError, docutils.utils.SystemMessage) as error:
        return [first_line(messages.getvalue()) or first_line(str(error))]

    problems = []
    if messages.getvalue().strip():
        problems.append(first_line(messages.getvalue()))
    if not document.get("title"):
        problems.append(f"{path}: no document title")
    return problems


def main(paths):
    if not paths:
        sys.exit("check_docs: no documents given")

    failed = 0
    for path in paths:
        problems = check(path)
        if problems:
            failed += 1
            print("\n".join(problems))
        print(f"{path}: {'fail' if problems else 'pass'}")

    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main(sys.argv[1:]))
