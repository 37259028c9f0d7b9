Known issues
============

Each line names a test or a target and gives the reason.
