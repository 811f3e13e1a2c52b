"""Chinook-SGM reference model and test inputs."""
