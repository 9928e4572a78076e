#!/usr/bin/env python3
"""Parses every reStructuredText document and fails on any warning or error."""
import glob
import io
import os
import sys

import docutils.core

ROOT = os.path.dirname(os.path.dirname(os.path.abspath(__file__)))
failed = False
paths = sorted(glob.glob(os.path.join(ROOT, "doc", "*.rst")))
paths += sorted(glob.glob(os.path.join(ROOT, "doc", "datapath", "*.rst")))
paths += sorted(glob.glob(os.path.join(ROOT, "dv", "**", "*.rst"), recursive=True))
for path in paths:
    messages = io.StringIO()
    with open(path) as handle:
        docutils.core.publish_doctree(handle.read(), source_path=path,
                                      settings_overrides={"report_level": 2, "halt_level": 5,
                                                          "warning_stream": messages})
    text = messages.getvalue().strip()
    print(f"{os.path.relpath(path, ROOT)}: {'clean' if not text else 'problems'}")
    if text:
        failed = True
        print(text)
print("FAIL" if failed else "PASS")
sys.exit(1 if failed else 0)
