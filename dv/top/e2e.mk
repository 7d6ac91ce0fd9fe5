# End-to-end traffic tests
