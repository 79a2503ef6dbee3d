"""Reference models"""
