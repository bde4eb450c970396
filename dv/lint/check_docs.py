#!/usr/bin/env python3
# =============================================================================
# check_docs.py : parse check of the reStructuredText documents
# =============================================================================

import io
import sys

import docutils.core
import docutils.utils

status = 0
for path in sys.argv[1:]:
    messages = io.StringIO()
    with open(path, encoding="utf-8") as handle:
        text = handle.read()
    try:
        docutils.core.publish_doctree(
            text,
            source_path=path,
            settings_overrides={"warning_stream": messages, "report_level": 2,
                                "halt_level": 5})
    except docutils.utils.SystemMessage as error:
        messages.write(f"{error}\n")
    if messages.getvalue():
        sys.stdout.write(messages.getvalue())
        status = 1
sys.exit(status)
