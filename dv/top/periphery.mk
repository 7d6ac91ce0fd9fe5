# Host periphery and error containment tests
