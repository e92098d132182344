"""PRE of the servo frame case 'basic'."""

import sys

import frame_case

if __name__ == "__main__":
    sys.argv += ["--scenario", "basic"]
    frame_case.main()
