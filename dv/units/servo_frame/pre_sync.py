"""PRE of the servo frame case 'sync'."""

import sys

import frame_case

if __name__ == "__main__":
    sys.argv += ["--scenario", "sync"]
    frame_case.main()
