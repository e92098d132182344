"""PRE of the servo frame case 'window'."""

import sys

import frame_case

if __name__ == "__main__":
    sys.argv += ["--scenario", "window"]
    frame_case.main()
