"""PRE of the servo frame case 'extra'."""

import sys

import frame_case

if __name__ == "__main__":
    sys.argv += ["--scenario", "extra"]
    frame_case.main()
