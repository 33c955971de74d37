Known issues
============

Every failing test, missed target and feature not yet built, a line and a reason each.

Features not yet built
----------------------

