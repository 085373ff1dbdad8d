Known issues
============

This list is kept current. Each entry is one line with its reason.
